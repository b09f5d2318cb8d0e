// LSU control and status registers

module rdl_top_csr
  import rdl_pkg::*;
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
    input logic mdp_csr_busy_i
);

  localparam logic [15:0] WINDOW_RESET = 16'd64;
  localparam logic [15:0] THRESHOLD_RESET = 16'd16;
  localparam int unsigned MDPCTL_CLEAR_BIT = 8;

  mdp_mode_e mdp_mode_q;
  logic [15:0] mdp_window_q;
  logic [15:0] mdp_threshold_q;
  logic mdp_clear_q;
  logic resp_valid_q;
  csr_resp_t resp_q;

  logic is_mdpctl;
  logic is_mdpmon;
  logic is_pmp;
  logic mode_legal;
  csr_resp_t resp_d;

  assign is_mdpctl = (core_csr_i.addr == CSR_MDPCTL);
  assign is_mdpmon = (core_csr_i.addr == CSR_MDPMON);
  assign is_pmp = (core_csr_i.addr == CSR_PMPCFG0) || (core_csr_i.addr == CSR_PMPCFG2)
      || (core_csr_i.addr[CSR_ADDR_WIDTH-1:4] == CSR_PMPADDR0[CSR_ADDR_WIDTH-1:4]);
  assign mode_legal = (core_csr_i.wdata[1:0] != 2'b11);

  // Decode reads
  always_comb begin
    resp_d = '0;
    if (is_mdpctl) begin
      resp_d.rdata = XLEN'({mdp_csr_busy_i, 6'd0, mdp_mode_q});
    end else if (is_mdpmon) begin
      resp_d.rdata = {32'd0, mdp_threshold_q, mdp_window_q};
    end else if (!is_pmp) begin
      resp_d.error = 1'b1;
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

endmodule
