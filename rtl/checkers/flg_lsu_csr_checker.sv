// CSR checker

module flg_lsu_csr_checker
  import flg_pkg::*;
#(
    parameter int PMP_ENTRIES   = 16,
    parameter int PMP_CFG_BITS  = 8,
    parameter int PMP_ADDR_BITS = PA_WIDTH - 2
) (
    input logic clk,
    input logic rst,

    input logic                                      csr_valid,
    input logic                                      csr_write,
    input logic                                      csr_resp_valid,
    input logic [PMP_ENTRIES-1:0][ PMP_CFG_BITS-1:0] pmp_cfg,
    input logic [PMP_ENTRIES-1:0]                    pmp_cfg_locked,
    input logic [PMP_ENTRIES-1:0]                    pmp_addr_locked,
    input logic [PMP_ENTRIES-1:0][PMP_ADDR_BITS-1:0] pmp_addr
);

  // Answer every access exactly one cycle later
  a_resp_next_cycle :
  assert property (@(posedge clk) disable iff (rst) csr_valid |=> csr_resp_valid);

  a_resp_only_after_access :
  assert property (@(posedge clk) disable iff (rst) csr_resp_valid |-> $past(csr_valid));

  a_reset_quiet :
  assert property (@(posedge clk) rst |=> !csr_resp_valid);

  for (genvar i = 0; i < PMP_ENTRIES; i++) begin : g_entry
    // Keep locked entries and reserved fields
    a_cfg_locked :
    assert property (@(posedge clk) disable iff (rst) pmp_cfg_locked[i] |=> $stable(pmp_cfg[i]));

    a_addr_locked :
    assert property (@(posedge clk) disable iff (rst) pmp_addr_locked[i] |=> $stable(pmp_addr[i]));

    a_cfg_legal :
    assert property (@(posedge clk) disable iff (rst)
        pmp_cfg[i][6:5] == 2'b00 && !(pmp_cfg[i][1] && !pmp_cfg[i][0]));

    a_cfg_only_on_write :
    assert property (@(posedge clk) disable iff (rst) !(csr_valid && csr_write) |=> $stable(
        pmp_cfg[i]
    ) && $stable(
        pmp_addr[i]
    ));
  end

endmodule

bind flg_lsu_csr flg_lsu_csr_checker u_checker (
    .clk            (clk),
    .rst            (rst),
    .csr_valid      (csr_valid),
    .csr_write      (csr_write),
    .csr_resp_valid (csr_resp_valid),
    .pmp_cfg        (pmp_cfg),
    .pmp_cfg_locked (pmp_cfg_locked),
    .pmp_addr_locked(pmp_addr_locked),
    .pmp_addr       (pmp_addr)
);
