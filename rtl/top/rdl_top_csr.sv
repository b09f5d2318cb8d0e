// LSU control and status registers

module rdl_top_csr
  import rdl_pkg::*;
  import rdl_tlb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic core_csr_valid_i,
    input csr_req_t core_csr_i,
    output logic csr_core_valid_o,
    output csr_resp_t csr_core_o,

    output mdp_mode_e csr_mdp_mode_o,
    output logic [15:0] csr_mdp_window_o,
    output logic [15:0] csr_mdp_threshold_o,
    output logic csr_mdp_clear_o,
    input logic mdp_csr_busy_i,

    output logic csr_top_load_pipe_enable_o,

    output pmp_cfg_t  [PMP_ENTRIES-1:0] csr_tlb_pmp_cfg_o,
    output pmp_addr_t [PMP_ENTRIES-1:0] csr_tlb_pmp_addr_o
);

  localparam logic [15:0] WINDOW_RESET = 16'd64;
  localparam logic [15:0] THRESHOLD_RESET = 16'd16;
  localparam int unsigned MDPCTL_CLEAR_BIT = 8;
  localparam int unsigned PMP_CFG_PER_CSR = 8;

  mdp_mode_e mdp_mode_q;
  logic [15:0] mdp_window_q;
  logic [15:0] mdp_threshold_q;
  logic mdp_clear_q;
  logic load_pipe_enable_q;
  logic resp_valid_q;
  csr_resp_t resp_q;

  logic is_mdpctl;
  logic is_mdpmon;
  logic is_lsuctl;
  logic is_pmpcfg;
  logic is_pmpaddr;
  logic cfg_high;
  logic [$clog2(PMP_ENTRIES)-1:0] addr_entry;
  logic mode_legal;
  csr_resp_t resp_d;

  pmp_cfg_t [PMP_ENTRIES-1:0] pmp_cfg_q;
  pmp_addr_t [PMP_ENTRIES-1:0] pmp_addr_q;
  logic [PMP_ENTRIES-1:0] addr_locked;
  data_t cfg_rdata;
  data_t addr_rdata;

  assign is_mdpctl  = (core_csr_i.addr == CSR_MDPCTL);
  assign is_mdpmon  = (core_csr_i.addr == CSR_MDPMON);
  assign is_lsuctl  = (core_csr_i.addr == CSR_LSUCTL);
  assign is_pmpcfg  = (core_csr_i.addr == CSR_PMPCFG0) || (core_csr_i.addr == CSR_PMPCFG2);
  assign is_pmpaddr = (core_csr_i.addr[CSR_ADDR_WIDTH-1:4] == CSR_PMPADDR0[CSR_ADDR_WIDTH-1:4]);
  assign cfg_high   = (core_csr_i.addr == CSR_PMPCFG2);
  assign addr_entry = core_csr_i.addr[$clog2(PMP_ENTRIES)-1:0];
  assign mode_legal = (core_csr_i.wdata[1:0] != 2'b11);

  // Decode reads
  always_comb begin
    resp_d = '0;
    if (is_mdpctl) begin
      resp_d.rdata = XLEN'({mdp_csr_busy_i, 6'd0, mdp_mode_q});
    end else if (is_mdpmon) begin
      resp_d.rdata = {32'd0, mdp_threshold_q, mdp_window_q};
    end else if (is_lsuctl) begin
      resp_d.rdata = XLEN'(load_pipe_enable_q) << LSUCTL_LOAD_PIPE_BIT;
    end else if (is_pmpcfg) begin
      resp_d.rdata = cfg_rdata;
    end else if (is_pmpaddr) begin
      resp_d.rdata = addr_rdata;
    end else begin
      resp_d.error = 1'b1;
    end
  end

  // Read the PMP registers
  always_comb begin
    cfg_rdata = '0;
    for (int slot = 0; slot < PMP_CFG_PER_CSR; slot++) begin
      cfg_rdata[slot*PMP_CFG_BITS+:PMP_CFG_BITS] =
          pmp_cfg_byte(pmp_cfg_q[(cfg_high?PMP_CFG_PER_CSR : 0)+slot]);
    end
  end

  // Bit 0 of a TOR or OFF address reads 0 with the 8-byte granule
  always_comb begin
    pmp_addr_t value;
    value = pmp_addr_q[addr_entry];
    if (pmp_cfg_q[addr_entry].mode != PMP_NAPOT) begin
      value[0] = 1'b0;
    end
    addr_rdata = XLEN'(value);
  end

  // Find the address registers a lock protects
  always_comb begin
    for (int entry = 0; entry < PMP_ENTRIES; entry++) begin
      addr_locked[entry] = pmp_cfg_q[entry].lock;
      if ((entry + 1 < PMP_ENTRIES) && pmp_cfg_q[(entry + 1) % PMP_ENTRIES].lock
          && (pmp_cfg_q[(entry + 1) % PMP_ENTRIES].mode == PMP_TOR)) begin
        addr_locked[entry] = 1'b1;
      end
    end
  end

  // Write PMP configuration bytes that are not locked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmp_cfg_q <= '0;
    end else if (core_csr_valid_i && core_csr_i.write && is_pmpcfg) begin
      for (int slot = 0; slot < PMP_CFG_PER_CSR; slot++) begin
        if (!pmp_cfg_q[(cfg_high?PMP_CFG_PER_CSR : 0)+slot].lock) begin
          pmp_cfg_q[(cfg_high?PMP_CFG_PER_CSR : 0)+slot] <=
              pmp_cfg_legal(core_csr_i.wdata[slot*PMP_CFG_BITS+:PMP_CFG_BITS]);
        end
      end
    end
  end

  // Write a PMP address that is not locked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmp_addr_q <= '0;
    end else if (core_csr_valid_i && core_csr_i.write && is_pmpaddr && !addr_locked[addr_entry]) begin
      pmp_addr_q[addr_entry] <= core_csr_i.wdata[PMP_ADDR_WIDTH-1:0];
    end
  end

  // Apply writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mdp_mode_q <= MDP_CONSERVATIVE;
      mdp_window_q <= WINDOW_RESET;
      mdp_threshold_q <= THRESHOLD_RESET;
    end else if (core_csr_valid_i && core_csr_i.write) begin
      if (is_mdpctl && mode_legal) begin
        mdp_mode_q <= mdp_mode_e'(core_csr_i.wdata[1:0]);
      end
      if (is_mdpmon) begin
        mdp_window_q <= core_csr_i.wdata[15:0];
        mdp_threshold_q <= core_csr_i.wdata[31:16];
      end
    end
  end

  // Write the load pipe enable
  // The register is read by the pipes in the cycle after the write, which is the second cycle
  // after the core's request because the request passes the input register first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pipe_enable_q <= 1'b1;
    end else if (core_csr_valid_i && core_csr_i.write && is_lsuctl) begin
      load_pipe_enable_q <= core_csr_i.wdata[LSUCTL_LOAD_PIPE_BIT];
    end
  end

  // Pulse the predictor clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mdp_clear_q <= 1'b0;
    end else begin
      mdp_clear_q <= core_csr_valid_i && core_csr_i.write && is_mdpctl &&
          core_csr_i.wdata[MDPCTL_CLEAR_BIT];
    end
  end

  // Register the response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= core_csr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (core_csr_valid_i) begin
      resp_q <= resp_d;
    end
  end

  assign csr_core_valid_o = resp_valid_q;
  assign csr_core_o = resp_q;
  assign csr_mdp_mode_o = mdp_mode_q;
  assign csr_mdp_window_o = mdp_window_q;
  assign csr_mdp_threshold_o = mdp_threshold_q;
  assign csr_mdp_clear_o = mdp_clear_q;
  assign csr_top_load_pipe_enable_o = load_pipe_enable_q;
  assign csr_tlb_pmp_cfg_o = pmp_cfg_q;
  assign csr_tlb_pmp_addr_o = pmp_addr_q;

endmodule
