// DTLB checker

module flg_dtlb_checker
  import flg_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic                                          translate,
    input logic [DTLB_PORTS-1:0]                         lookup_valid,
    input logic [DTLB_PORTS-1:0][      DTLB_ENTRIES-1:0] lookup_match,
    input logic [DTLB_PORTS-1:0]                         result_hit,
    input logic [DTLB_PORTS-1:0]                         result_miss,
    input logic [DTLB_PORTS-1:0]                         result_page_fault,
    input logic [DTLB_PORTS-1:0]                         result_access_fault,
    input logic [DTLB_PORTS-1:0]                         miss_id_valid,
    input logic [DTLB_PORTS-1:0][DTLB_MISS_ID_WIDTH-1:0] miss_id,

    input logic [DTLB_MISSES-1:0] slot_busy,
    input logic [DTLB_MISSES-1:0] slot_alloc,
    input logic [DTLB_MISSES-1:0] slot_dropped,
    input logic [DTLB_MISSES-1:0] slot_fault,
    input logic [DTLB_MISSES-1:0] slot_claimed,
    input logic                   drop,

    input logic                          install_valid,
    input logic [DTLB_MISS_ID_WIDTH-1:0] install_slot,
    input logic                          wake_valid,
    input logic [DTLB_MISS_ID_WIDTH-1:0] wake_id,

    input logic                          ptw_req_valid,
    input logic                          ptw_req_ready,
    input logic [DTLB_MISS_ID_WIDTH-1:0] ptw_req_id,
    input logic [         VPN_WIDTH-1:0] ptw_req_vpn,
    input logic [        ASID_WIDTH-1:0] ptw_req_asid,
    input logic                          ptw_resp_valid,
    input logic [DTLB_MISS_ID_WIDTH-1:0] ptw_resp_id,

    input logic                  sfence_req_valid,
    input logic                  sfence_req_ready,
    input logic                  sfence_req_has_vaddr,
    input logic [ VPN_WIDTH-1:0] sfence_req_vpn,
    input logic                  sfence_req_has_asid,
    input logic [ASID_WIDTH-1:0] sfence_req_asid
);

  logic [DTLB_MISSES-1:0] woken_since_alloc;
  logic [DTLB_MISSES-1:0] walk_outstanding;
  logic [DTLB_MISSES-1:0][7:0] fault_cycles;

  // A held walk fault frees its slot after at most this many cycles
  localparam int FaultHoldLimit = 64;

  // Track wakes and walks per slot
  always_ff @(posedge clk) begin
    if (rst) begin
      woken_since_alloc <= '0;
      walk_outstanding  <= '0;
      fault_cycles      <= '0;
    end else begin
      for (int s = 0; s < DTLB_MISSES; s++) begin
        if (slot_alloc[s]) begin
          woken_since_alloc[s] <= 1'b0;
        end else if (wake_valid && wake_id == DTLB_MISS_ID_WIDTH'(s)) begin
          woken_since_alloc[s] <= 1'b1;
        end
        fault_cycles[s] <= slot_fault[s] ? fault_cycles[s] + 1'b1 : '0;
        if (ptw_resp_valid && ptw_resp_id == DTLB_MISS_ID_WIDTH'(s)) begin
          walk_outstanding[s] <= 1'b0;
        end else if (ptw_req_valid && ptw_req_ready && ptw_req_id == DTLB_MISS_ID_WIDTH'(s)) begin
          walk_outstanding[s] <= 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < DTLB_PORTS; p++) begin : g_port
    // Check one entry per lookup
    a_one_match :
    assert property (@(posedge clk) disable iff (rst) lookup_valid[p] && translate |-> $onehot0(
        lookup_match[p]
    ));

    a_one_result :
    assert property (@(posedge clk) disable iff (rst) lookup_valid[p] |-> $onehot(
        {result_hit[p], result_miss[p], result_page_fault[p], result_access_fault[p]}
    ));

    a_no_result_idle :
    assert property (@(posedge clk) disable iff (rst)
        !lookup_valid[p] |->
        !(result_hit[p] || result_miss[p] || result_page_fault[p] || result_access_fault[p] ||
          miss_id_valid[p]));

    // Check that a returned id is live and not yet woken
    a_id_on_miss :
    assert property (@(posedge clk) disable iff (rst) miss_id_valid[p] |-> result_miss[p]);

    a_id_allocated :
    assert property (@(posedge clk) disable iff (rst)
        miss_id_valid[p] |-> slot_busy[miss_id[p]] || slot_alloc[miss_id[p]]);

    a_id_not_woken :
    assert property (@(posedge clk) disable iff (rst)
        miss_id_valid[p] && !slot_alloc[miss_id[p]] |-> !woken_since_alloc[miss_id[p]]);
  end

  // Check wakes and installs
  a_wake_busy :
  assert property (@(posedge clk) disable iff (rst) wake_valid |-> slot_busy[wake_id]);

  a_wake_again_only_at_release :
  assert property (@(posedge clk) disable iff (rst)
      wake_valid && woken_since_alloc[wake_id] |=> !slot_busy[$past(
      wake_id
  )]);

  a_install_live :
  assert property (@(posedge clk) disable iff (rst)
      install_valid |-> !drop && !slot_dropped[install_slot] && slot_busy[install_slot]);

  for (genvar s = 0; s < DTLB_MISSES; s++) begin : g_slot
    a_fault_bounded :
    assert property (@(posedge clk) disable iff (rst) fault_cycles[s] <= 8'(FaultHoldLimit));

    a_claim_frees :
    assert property (@(posedge clk) disable iff (rst) slot_claimed[s] |=> !slot_fault[s]);
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) (slot_alloc & slot_busy) == '0);

  // Check the L2 TLB handshakes
  a_ptw_req_stable :
  assert property (@(posedge clk) disable iff (rst)
      ptw_req_valid && !ptw_req_ready |=>
      ptw_req_valid && $stable(
      ptw_req_id
  ) && $stable(
      ptw_req_vpn
  ) && $stable(
      ptw_req_asid
  ));

  a_ptw_req_new :
  assert property (@(posedge clk) disable iff (rst)
      ptw_req_valid |-> !walk_outstanding[ptw_req_id]);

  a_ptw_resp_expected :
  assert property (@(posedge clk) disable iff (rst)
      ptw_resp_valid |-> walk_outstanding[ptw_resp_id]);

  a_sfence_req_stable :
  assert property (@(posedge clk) disable iff (rst)
      sfence_req_valid && !sfence_req_ready |=>
      sfence_req_valid && $stable(
      sfence_req_has_vaddr
  ) && $stable(
      sfence_req_vpn
  ) && $stable(
      sfence_req_has_asid
  ) && $stable(
      sfence_req_asid
  ));

  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !ptw_req_valid && !sfence_req_valid && !wake_valid);

endmodule

bind flg_dtlb flg_dtlb_checker u_checker (
    .clk                 (clk),
    .rst                 (rst),
    .translate           (translate),
    .lookup_valid        (lookup_valid),
    .lookup_match        (lookup_match),
    .result_hit          (lookup_hit),
    .result_miss         ({lookup2.miss, lookup1.miss, lookup0.miss}),
    .result_page_fault   (lookup_page_fault),
    .result_access_fault (lookup_access_fault),
    .miss_id_valid       (miss_id_valid),
    .miss_id             (miss_id),
    .slot_busy           (u_miss.slot_busy),
    .slot_alloc          (u_miss.slot_alloc),
    .slot_dropped        (u_miss.slot_dropped),
    .slot_fault          (u_miss.slot_page_fault | u_miss.slot_access_fault),
    .slot_claimed        (u_miss.slot_claimed),
    .drop                (drop),
    .install_valid       (install_valid),
    .install_slot        (u_miss.response_id),
    .wake_valid          (wake_valid),
    .wake_id             (wake_id),
    .ptw_req_valid       (ptw_req_valid),
    .ptw_req_ready       (ptw_req_ready),
    .ptw_req_id          (ptw_req_id),
    .ptw_req_vpn         (ptw_req_vpn),
    .ptw_req_asid        (ptw_req_asid),
    .ptw_resp_valid      (ptw_resp_valid),
    .ptw_resp_id         (ptw_resp_id),
    .sfence_req_valid    (sfence_req_valid),
    .sfence_req_ready    (sfence_req_ready),
    .sfence_req_has_vaddr(sfence_req_has_vaddr),
    .sfence_req_vpn      (sfence_req_vpn),
    .sfence_req_has_asid (sfence_req_has_asid),
    .sfence_req_asid     (sfence_req_asid)
);

bind flg_dtlb flg_hold_checker #(
    .NAME   ("flg_dtlb tag"),
    .ENTRIES(DTLB_ENTRIES),
    .WIDTH  (36)
) u_tag_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (install_write),
    .payload(entry_tag)
);

bind flg_dtlb flg_hold_checker #(
    .NAME   ("flg_dtlb translation"),
    .ENTRIES(DTLB_ENTRIES),
    .WIDTH  (PPN_WIDTH)
) u_ppn_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (install_write),
    .payload(entry_ppn)
);

bind flg_dtlb flg_hold_checker #(
    .NAME   ("flg_dtlb flags"),
    .ENTRIES(DTLB_ENTRIES),
    .WIDTH  (PTE_FLAGS_WIDTH)
) u_flags_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (install_write),
    .payload(entry_flags)
);
