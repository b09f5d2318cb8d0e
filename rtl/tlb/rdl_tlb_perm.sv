// DTLB hit permission check

module rdl_tlb_perm
  import rdl_pkg::*;
  import rdl_tlb_pkg::*;
(
    input logic translate_i,
    input logic hit_i,
    input pte_perm_t perm_i,
    input logic access_i,
    input logic store_i,
    input priv_e priv_i,
    input logic sum_i,
    input logic mxr_i,

    output logic page_fault_o,
    output logic access_fault_o
);

  logic fault_entry;
  logic walk_access_fault;
  logic priv_fault;
  logic read_fault;
  logic write_fault;

  // Decode cached walker faults
  assign fault_entry = !perm_i.r && !perm_i.w && !perm_i.x;
  assign walk_access_fault = fault_entry && access_i;

  // Check the privilege against U
  assign priv_fault = perm_i.u ? ((priv_i == PRIV_SUPERVISOR) && !sum_i) : (priv_i == PRIV_USER);

  // Check read and write permission
  assign read_fault = !(perm_i.r || (mxr_i && perm_i.x));
  assign write_fault = !(perm_i.r && perm_i.w) || !perm_i.d;

  assign page_fault_o = translate_i && hit_i && !walk_access_fault
      && (fault_entry || priv_fault || (store_i ? write_fault : read_fault));
  assign access_fault_o = translate_i && hit_i && access_i && !page_fault_o;

endmodule
