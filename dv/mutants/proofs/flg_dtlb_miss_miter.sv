// DTLB miss slot mutant miter

module flg_dtlb_miss_miter
  import flg_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic [        DTLB_PORTS-1:0]                lookup_miss,
    input logic [        DTLB_PORTS-1:0][VPN_WIDTH-1:0] lookup_vpn,
    input logic [        ASID_WIDTH-1:0]                asid,
    input logic                                         drop,
    input logic                                         ptw_req_ready,
    input logic                                         ptw_resp_valid,
    input logic [DTLB_MISS_ID_WIDTH-1:0]                ptw_resp_id,
    input logic [         PPN_WIDTH-1:0]                ptw_resp_ppn,
    input logic [  PAGE_LEVEL_WIDTH-1:0]                ptw_resp_level,
    input logic [   PTE_FLAGS_WIDTH-1:0]                ptw_resp_flags,
    input logic                                         ptw_resp_page_fault,
    input logic                                         ptw_resp_access_fault
);

  localparam int TagBits = 36;

  typedef struct packed {
    logic [DTLB_PORTS-1:0]                         claim_page_fault;
    logic [DTLB_PORTS-1:0]                         claim_access_fault;
    logic [DTLB_PORTS-1:0]                         miss_id_valid;
    logic [DTLB_PORTS-1:0][DTLB_MISS_ID_WIDTH-1:0] miss_id;
    logic                                          ptw_req_valid;
    logic [DTLB_MISS_ID_WIDTH-1:0]                 ptw_req_id;
    logic [VPN_WIDTH-1:0]                          ptw_req_vpn;
    logic [ASID_WIDTH-1:0]                         ptw_req_asid;
    logic                                          install_valid;
    logic [TagBits-1:0]                            install_tag;
    logic [ASID_WIDTH-1:0]                         install_asid;
    logic [PPN_WIDTH-1:0]                          install_ppn;
    logic [PAGE_LEVEL_WIDTH-1:0]                   install_level;
    logic [PTE_FLAGS_WIDTH-1:0]                    install_flags;
    logic                                          wake_valid;
    logic [DTLB_MISS_ID_WIDTH-1:0]                 wake_id;
  } outputs_t;

  outputs_t gold_out;
  outputs_t gate_out;

  flg_dtlb_miss #(
      .TAG_BITS(TagBits)
  ) gold (
      .clk                  (clk),
      .rst                  (rst),
      .lookup_miss          (lookup_miss),
      .lookup_vpn           (lookup_vpn),
      .asid                 (asid),
      .claim_page_fault     (gold_out.claim_page_fault),
      .claim_access_fault   (gold_out.claim_access_fault),
      .miss_id_valid        (gold_out.miss_id_valid),
      .miss_id              (gold_out.miss_id),
      .drop                 (drop),
      .ptw_req_valid        (gold_out.ptw_req_valid),
      .ptw_req_ready        (ptw_req_ready),
      .ptw_req_id           (gold_out.ptw_req_id),
      .ptw_req_vpn          (gold_out.ptw_req_vpn),
      .ptw_req_asid         (gold_out.ptw_req_asid),
      .ptw_resp_valid       (ptw_resp_valid),
      .ptw_resp_id          (ptw_resp_id),
      .ptw_resp_ppn         (ptw_resp_ppn),
      .ptw_resp_level       (ptw_resp_level),
      .ptw_resp_flags       (ptw_resp_flags),
      .ptw_resp_page_fault  (ptw_resp_page_fault),
      .ptw_resp_access_fault(ptw_resp_access_fault),
      .install_valid        (gold_out.install_valid),
      .install_tag          (gold_out.install_tag),
      .install_asid         (gold_out.install_asid),
      .install_ppn          (gold_out.install_ppn),
      .install_level        (gold_out.install_level),
      .install_flags        (gold_out.install_flags),
      .wake_valid           (gold_out.wake_valid),
      .wake_id              (gold_out.wake_id)
  );

  flg_dtlb_miss_gate #(
      .TAG_BITS(TagBits)
  ) gate (
      .clk                  (clk),
      .rst                  (rst),
      .lookup_miss          (lookup_miss),
      .lookup_vpn           (lookup_vpn),
      .asid                 (asid),
      .claim_page_fault     (gate_out.claim_page_fault),
      .claim_access_fault   (gate_out.claim_access_fault),
      .miss_id_valid        (gate_out.miss_id_valid),
      .miss_id              (gate_out.miss_id),
      .drop                 (drop),
      .ptw_req_valid        (gate_out.ptw_req_valid),
      .ptw_req_ready        (ptw_req_ready),
      .ptw_req_id           (gate_out.ptw_req_id),
      .ptw_req_vpn          (gate_out.ptw_req_vpn),
      .ptw_req_asid         (gate_out.ptw_req_asid),
      .ptw_resp_valid       (ptw_resp_valid),
      .ptw_resp_id          (ptw_resp_id),
      .ptw_resp_ppn         (ptw_resp_ppn),
      .ptw_resp_level       (ptw_resp_level),
      .ptw_resp_flags       (ptw_resp_flags),
      .ptw_resp_page_fault  (ptw_resp_page_fault),
      .ptw_resp_access_fault(ptw_resp_access_fault),
      .install_valid        (gate_out.install_valid),
      .install_tag          (gate_out.install_tag),
      .install_asid         (gate_out.install_asid),
      .install_ppn          (gate_out.install_ppn),
      .install_level        (gate_out.install_level),
      .install_flags        (gate_out.install_flags),
      .wake_valid           (gate_out.wake_valid),
      .wake_id              (gate_out.wake_id)
  );

  // Start both copies from one power-up state, then reset them
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) begin
      assume (rst);
      assume (gold.request_active == gate.request_active);
      assume (gold.request_slot == gate.request_slot);
      assume (gold.response_valid == gate.response_valid);
      assume (gold.response_id == gate.response_id);
      assume (gold.response_ppn == gate.response_ppn);
      assume (gold.response_level == gate.response_level);
      assume (gold.response_flags == gate.response_flags);
      assume (gold.response_page_fault == gate.response_page_fault);
      assume (gold.response_access_fault == gate.response_access_fault);
      assume (gold.slot_busy == gate.slot_busy);
      assume (gold.slot_sent == gate.slot_sent);
      assume (gold.slot_responded == gate.slot_responded);
      assume (gold.slot_dropped == gate.slot_dropped);
      assume (gold.slot_wake_pending == gate.slot_wake_pending);
      assume (gold.slot_woken == gate.slot_woken);
      assume (gold.slot_page_fault == gate.slot_page_fault);
      assume (gold.slot_access_fault == gate.slot_access_fault);
      assume (gold.slot_fault_age == gate.slot_fault_age);
      assume (gold.slot_vpn == gate.slot_vpn);
      assume (gold.slot_asid == gate.slot_asid);
    end
  end

  // Every register but the dropped flags stays equal, a busy slot's dropped flag too,
  // and every output once the first reset has been applied
  always_comb begin
    assert (gold.request_active == gate.request_active);
    assert (gold.request_slot == gate.request_slot);
    assert (gold.response_valid == gate.response_valid);
    assert (gold.response_id == gate.response_id);
    assert (gold.response_ppn == gate.response_ppn);
    assert (gold.response_level == gate.response_level);
    assert (gold.response_flags == gate.response_flags);
    assert (gold.response_page_fault == gate.response_page_fault);
    assert (gold.response_access_fault == gate.response_access_fault);
    assert (gold.slot_busy == gate.slot_busy);
    assert (gold.slot_sent == gate.slot_sent);
    assert (gold.slot_responded == gate.slot_responded);
    assert (gold.slot_wake_pending == gate.slot_wake_pending);
    assert (gold.slot_woken == gate.slot_woken);
    assert (gold.slot_page_fault == gate.slot_page_fault);
    assert (gold.slot_access_fault == gate.slot_access_fault);
    assert (gold.slot_fault_age == gate.slot_fault_age);
    assert (gold.slot_vpn == gate.slot_vpn);
    assert (gold.slot_asid == gate.slot_asid);
    for (int s = 0; s < DTLB_MISSES; s++) begin
      if (gold.slot_busy[s]) assert (gold.slot_dropped[s] == gate.slot_dropped[s]);
    end
    if (!first_cycle) assert (gold_out == gate_out);
  end

endmodule
