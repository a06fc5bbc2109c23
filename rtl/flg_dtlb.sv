// Data TLB

module flg_dtlb
  import flg_pkg::*;
(
    input logic clk,
    input logic rst,

    // Translation state
    input  logic [     PRIV_WIDTH-1:0] priv,
    input  logic [SATP_MODE_WIDTH-1:0] satp_mode,
    input  logic [     ASID_WIDTH-1:0] satp_asid,
    input  logic                       status_sum,
    input  logic                       status_mxr,
    input  logic                       status_mprv,
    input  logic [     PRIV_WIDTH-1:0] status_mpp,
    output logic [    XLATE_WIDTH-1:0] xlate_mode,

    // Lookup ports: load pipe 0, load pipe 1, store-address pipe
    flg_tlb_lookup_if.dtlb lookup0,
    flg_tlb_lookup_if.dtlb lookup1,
    flg_tlb_lookup_if.dtlb lookup2,

    flg_lq_wake_if.tlb wake,
    flg_sfence_if.dtlb sfence,

    // L2 TLB
    output logic                          ptw_req_valid,
    input  logic                          ptw_req_ready,
    output logic [DTLB_MISS_ID_WIDTH-1:0] ptw_req_id,
    output logic [         VPN_WIDTH-1:0] ptw_req_vpn,
    output logic [        ASID_WIDTH-1:0] ptw_req_asid,
    input  logic                          ptw_resp_valid,
    input  logic [DTLB_MISS_ID_WIDTH-1:0] ptw_resp_id,
    input  logic [         PPN_WIDTH-1:0] ptw_resp_ppn,
    input  logic [  PAGE_LEVEL_WIDTH-1:0] ptw_resp_level,
    input  logic [   PTE_FLAGS_WIDTH-1:0] ptw_resp_flags,
    input  logic                          ptw_resp_page_fault,
    input  logic                          ptw_resp_access_fault,
    output logic                          sfence_req_valid,
    input  logic                          sfence_req_ready,
    output logic                          sfence_req_has_vaddr,
    output logic [         VPN_WIDTH-1:0] sfence_req_vpn,
    output logic                          sfence_req_has_asid,
    output logic [        ASID_WIDTH-1:0] sfence_req_asid,
    input  logic                          sfence_done
);

  // Entries tag VA[47:12]. Sv39 addresses are canonical, so their bits 47:39
  // repeat bit 38 and the same tag serves both modes.
  localparam int TagWidth = 36;
  localparam int LevelBits = 9;
  localparam int Sv39VaBits = 39;
  localparam int Sv48VaBits = 48;
  localparam int EntryIndexWidth = $clog2(DTLB_ENTRIES);

  typedef enum logic [1:0] {
    SFENCE_IDLE,
    SFENCE_SEND,
    SFENCE_WAIT
  } sfence_state_e;

  // Entry array
  logic [      DTLB_ENTRIES-1:0]                         entry_valid;
  logic [      DTLB_ENTRIES-1:0]                         entry_used;
  logic [      DTLB_ENTRIES-1:0][          TagWidth-1:0] entry_tag;
  logic [      DTLB_ENTRIES-1:0][        ASID_WIDTH-1:0] entry_asid;
  logic [      DTLB_ENTRIES-1:0]                         entry_global;
  logic [      DTLB_ENTRIES-1:0]                         entry_compare_low;
  logic [      DTLB_ENTRIES-1:0]                         entry_compare_mid;
  logic [      DTLB_ENTRIES-1:0][         PPN_WIDTH-1:0] entry_ppn;
  logic [      DTLB_ENTRIES-1:0][   PTE_FLAGS_WIDTH-1:0] entry_flags;
  logic [      DTLB_ENTRIES-1:0]                         entry_asid_match;
  logic [      DTLB_ENTRIES-1:0]                         entry_valid_next;
  logic [      DTLB_ENTRIES-1:0]                         entry_used_next;

  // Lookup ports, flattened
  logic [        DTLB_PORTS-1:0]                         lookup_valid;
  logic [        DTLB_PORTS-1:0][          VA_WIDTH-1:0] lookup_va;
  logic [        DTLB_PORTS-1:0]                         lookup_store;
  logic [        DTLB_PORTS-1:0][         VPN_WIDTH-1:0] lookup_vpn;
  logic [        DTLB_PORTS-1:0][      DTLB_ENTRIES-1:0] lookup_match;
  logic [        DTLB_PORTS-1:0]                         lookup_canonical;
  logic [        DTLB_PORTS-1:0]                         lookup_allowed;
  logic [        DTLB_PORTS-1:0]                         lookup_miss;
  logic [        DTLB_PORTS-1:0]                         lookup_hit;
  logic [        DTLB_PORTS-1:0]                         lookup_page_fault;
  logic [        DTLB_PORTS-1:0]                         lookup_access_fault;
  logic [        DTLB_PORTS-1:0][         PPN_WIDTH-1:0] lookup_ppn;
  logic [        DTLB_PORTS-1:0][         PPN_WIDTH-1:0] entry_ppn_selected;
  logic [        DTLB_PORTS-1:0]                         claim_page_fault;
  logic [        DTLB_PORTS-1:0]                         claim_access_fault;
  logic [        DTLB_PORTS-1:0]                         miss_id_valid;
  logic [        DTLB_PORTS-1:0][DTLB_MISS_ID_WIDTH-1:0] miss_id;

  // Translation mode
  logic [        PRIV_WIDTH-1:0]                         effective_priv;
  logic                                                  translate;
  logic [   SATP_MODE_WIDTH-1:0]                         satp_mode_q;
  logic [        ASID_WIDTH-1:0]                         satp_asid_q;
  logic                                                  satp_changed;

  // Install and fence
  logic                                                  install_valid;
  logic [          TagWidth-1:0]                         install_tag;
  logic [        ASID_WIDTH-1:0]                         install_asid;
  logic [         PPN_WIDTH-1:0]                         install_ppn;
  logic [  PAGE_LEVEL_WIDTH-1:0]                         install_level;
  logic [   PTE_FLAGS_WIDTH-1:0]                         install_flags;
  logic                                                  install_compare_low;
  logic                                                  install_compare_mid;
  logic [      DTLB_ENTRIES-1:0]                         install_overlap;
  logic [      DTLB_ENTRIES-1:0]                         install_write;
  logic [   EntryIndexWidth-1:0]                         victim;
  logic                                                  wake_valid;
  logic [DTLB_MISS_ID_WIDTH-1:0]                         wake_id;
  logic                                                  sfence_apply;
  logic [      DTLB_ENTRIES-1:0]                         sfence_kill;
  logic                                                  drop;

  // Flatten the lookup ports
  assign lookup_valid = {lookup2.valid, lookup1.valid, lookup0.valid};
  assign lookup_va    = {lookup2.va, lookup1.va, lookup0.va};
  assign lookup_store = {lookup2.is_store, lookup1.is_store, lookup0.is_store};

  // Resolve the effective privilege and mode
  always_comb begin
    effective_priv = (priv == PRIV_M && status_mprv) ? status_mpp : priv;
    translate = effective_priv != PRIV_M &&
        (satp_mode == SATP_MODE_SV39 || satp_mode == SATP_MODE_SV48);
    if (!translate) begin
      xlate_mode = XLATE_BARE;
    end else if (satp_mode == SATP_MODE_SV39) begin
      xlate_mode = XLATE_SV39;
    end else begin
      xlate_mode = XLATE_SV48;
    end
  end

  // Compare the ASID once per entry for all ports
  always_comb begin
    for (int e = 0; e < DTLB_ENTRIES; e++) begin
      entry_asid_match[e] = entry_global[e] | (entry_asid[e] == satp_asid);
    end
  end

  // Search the entries and check permissions
  always_comb begin
    for (int p = 0; p < DTLB_PORTS; p++) begin
      logic [TagWidth-1:0] tag;
      logic [PPN_WIDTH-1:0] ppn;
      logic [PTE_FLAGS_WIDTH-1:0] flags;
      logic compare_low;
      logic compare_mid;
      logic readable;
      logic user_ok;
      logic dirty_ok;
      logic [VA_WIDTH-Sv39VaBits:0] upper;
      tag = lookup_va[p][PAGE_OFFSET_WIDTH+:TagWidth];
      lookup_vpn[p] = lookup_va[p][VA_WIDTH-1:PAGE_OFFSET_WIDTH];

      if (xlate_mode == XLATE_SV39) begin
        upper = lookup_va[p][VA_WIDTH-1:Sv39VaBits-1];
      end else begin
        upper = {
          {(Sv48VaBits - Sv39VaBits) {lookup_va[p][Sv48VaBits-1]}},
          lookup_va[p][VA_WIDTH-1:Sv48VaBits-1]
        };
      end
      lookup_canonical[p] = &upper | ~|upper;

      for (int e = 0; e < DTLB_ENTRIES; e++) begin
        lookup_match[p][e] = entry_valid[e] & entry_asid_match[e] &
            (entry_tag[e][TagWidth-1:2*LevelBits] == tag[TagWidth-1:2*LevelBits]) &
            (~entry_compare_mid[e] |
             (entry_tag[e][2*LevelBits-1:LevelBits] == tag[2*LevelBits-1:LevelBits])) &
            (~entry_compare_low[e] | (entry_tag[e][LevelBits-1:0] == tag[LevelBits-1:0]));
      end

      // Select the matching entry (one-hot)
      ppn = '0;
      flags = '0;
      compare_low = 1'b0;
      compare_mid = 1'b0;
      for (int e = 0; e < DTLB_ENTRIES; e++) begin
        ppn = ppn | ({PPN_WIDTH{lookup_match[p][e]}} & entry_ppn[e]);
        flags = flags | ({PTE_FLAGS_WIDTH{lookup_match[p][e]}} & entry_flags[e]);
        compare_low = compare_low | (lookup_match[p][e] & entry_compare_low[e]);
        compare_mid = compare_mid | (lookup_match[p][e] & entry_compare_mid[e]);
      end

      // Fill superpage offsets from the address
      if (!compare_mid) ppn[2*LevelBits-1:LevelBits] = tag[2*LevelBits-1:LevelBits];
      if (!compare_low) ppn[LevelBits-1:0] = tag[LevelBits-1:0];

      // Check R, W, X with MXR, U with SUM, and A and D
      readable = flags[PTE_R] | (flags[PTE_X] & status_mxr);
      if (effective_priv == PRIV_U) begin
        user_ok = flags[PTE_U];
      end else begin
        user_ok = ~flags[PTE_U] | status_sum;
      end
      dirty_ok = ~lookup_store[p] | flags[PTE_D];
      lookup_allowed[p] = (lookup_store[p] ? flags[PTE_W] : readable) & user_ok &
          flags[PTE_A] & dirty_ok;

      lookup_miss[p] = lookup_valid[p] & translate & lookup_canonical[p] & ~|lookup_match[p];
      entry_ppn_selected[p] = ppn;
    end
  end

  // Form the results, adding faults held by the miss slots
  always_comb begin
    for (int p = 0; p < DTLB_PORTS; p++) begin
      if (!translate) begin
        lookup_hit[p] = lookup_valid[p];
        lookup_page_fault[p] = 1'b0;
        lookup_access_fault[p] = 1'b0;
        lookup_ppn[p] = lookup_va[p][PA_WIDTH-1:PAGE_OFFSET_WIDTH];
      end else begin
        lookup_hit[p] = lookup_valid[p] & lookup_canonical[p] & |lookup_match[p] &
            lookup_allowed[p];
        lookup_page_fault[p] = lookup_valid[p] &
            (~lookup_canonical[p] | |lookup_match[p] & ~lookup_allowed[p] |
             claim_page_fault[p]);
        lookup_access_fault[p] = claim_access_fault[p];
        lookup_ppn[p] = entry_ppn_selected[p];
      end
    end
  end

  // Drive the lookup results
  assign lookup0.hit           = lookup_hit[0];
  assign lookup0.miss          = lookup_miss[0] & ~claim_page_fault[0] & ~claim_access_fault[0];
  assign lookup0.miss_id_valid = miss_id_valid[0];
  assign lookup0.miss_id       = miss_id[0];
  assign lookup0.page_fault    = lookup_page_fault[0];
  assign lookup0.access_fault  = lookup_access_fault[0];
  assign lookup0.ppn           = lookup_ppn[0];

  assign lookup1.hit           = lookup_hit[1];
  assign lookup1.miss          = lookup_miss[1] & ~claim_page_fault[1] & ~claim_access_fault[1];
  assign lookup1.miss_id_valid = miss_id_valid[1];
  assign lookup1.miss_id       = miss_id[1];
  assign lookup1.page_fault    = lookup_page_fault[1];
  assign lookup1.access_fault  = lookup_access_fault[1];
  assign lookup1.ppn           = lookup_ppn[1];

  assign lookup2.hit           = lookup_hit[2];
  assign lookup2.miss          = lookup_miss[2] & ~claim_page_fault[2] & ~claim_access_fault[2];
  assign lookup2.miss_id_valid = miss_id_valid[2];
  assign lookup2.miss_id       = miss_id[2];
  assign lookup2.page_fault    = lookup_page_fault[2];
  assign lookup2.access_fault  = lookup_access_fault[2];
  assign lookup2.ppn           = lookup_ppn[2];

  // Detect a satp change against a registered copy
  always_ff @(posedge clk) begin
    satp_mode_q <= satp_mode;
    satp_asid_q <= satp_asid;
  end

  assign satp_changed = (satp_mode != satp_mode_q) | (satp_asid != satp_asid_q);
  assign drop = sfence_apply | satp_changed;

  // Miss slots and the L2 TLB port
  flg_dtlb_miss #(
      .TAG_BITS(TagWidth)
  ) u_miss (
      .clk                  (clk),
      .rst                  (rst),
      .lookup_miss          (lookup_miss),
      .lookup_vpn           (lookup_vpn),
      .asid                 (satp_asid),
      .claim_page_fault     (claim_page_fault),
      .claim_access_fault   (claim_access_fault),
      .miss_id_valid        (miss_id_valid),
      .miss_id              (miss_id),
      .drop                 (drop),
      .ptw_req_valid        (ptw_req_valid),
      .ptw_req_ready        (ptw_req_ready),
      .ptw_req_id           (ptw_req_id),
      .ptw_req_vpn          (ptw_req_vpn),
      .ptw_req_asid         (ptw_req_asid),
      .ptw_resp_valid       (ptw_resp_valid),
      .ptw_resp_id          (ptw_resp_id),
      .ptw_resp_ppn         (ptw_resp_ppn),
      .ptw_resp_level       (ptw_resp_level),
      .ptw_resp_flags       (ptw_resp_flags),
      .ptw_resp_page_fault  (ptw_resp_page_fault),
      .ptw_resp_access_fault(ptw_resp_access_fault),
      .install_valid        (install_valid),
      .install_tag          (install_tag),
      .install_asid         (install_asid),
      .install_ppn          (install_ppn),
      .install_level        (install_level),
      .install_flags        (install_flags),
      .wake_valid           (wake_valid),
      .wake_id              (wake_id)
  );

  assign wake.tlb_refill_valid = wake_valid;
  assign wake.tlb_refill_id    = wake_id;

  // Find entries that the new one overlaps
  assign install_compare_low = install_level == PAGE_4K;
  assign install_compare_mid = install_level == PAGE_4K || install_level == PAGE_2M;

  always_comb begin
    logic [TagWidth-1:0] tag;
    tag = install_tag;
    for (int e = 0; e < DTLB_ENTRIES; e++) begin
      install_overlap[e] = entry_valid[e] &
          (entry_global[e] | install_flags[PTE_G] | (entry_asid[e] == install_asid)) &
          (entry_tag[e][TagWidth-1:2*LevelBits] == tag[TagWidth-1:2*LevelBits]) &
          (~entry_compare_mid[e] | ~install_compare_mid |
           (entry_tag[e][2*LevelBits-1:LevelBits] == tag[2*LevelBits-1:LevelBits])) &
          (~entry_compare_low[e] | ~install_compare_low |
           (entry_tag[e][LevelBits-1:0] == tag[LevelBits-1:0]));
    end
  end

  // Replace an invalid entry, else the first entry whose use bit is clear.
  // Replacement is not-recently-used, a pseudo-LRU with one use bit per entry
  // that hits and installs set, and that is cleared for all others when every
  // valid entry would have it set.
  always_comb begin
    logic [DTLB_ENTRIES-1:0] candidates;
    candidates = (~entry_valid != '0) ? ~entry_valid : ~entry_used;
    victim = '0;
    for (int e = DTLB_ENTRIES - 1; e >= 0; e--) begin
      if (candidates[e]) victim = EntryIndexWidth'(e);
    end
    install_write = '0;
    if (install_valid) install_write[victim] = 1'b1;
  end

  // Match the fence against every entry
  always_comb begin
    for (int e = 0; e < DTLB_ENTRIES; e++) begin
      logic address_match;
      logic asid_match;
      address_match = (entry_tag[e][TagWidth-1:2*LevelBits] ==
                       sfence_req_vpn[TagWidth-1:2*LevelBits]) &
          (~entry_compare_mid[e] |
           (entry_tag[e][2*LevelBits-1:LevelBits] == sfence_req_vpn[2*LevelBits-1:LevelBits])) &
          (~entry_compare_low[e] | (entry_tag[e][LevelBits-1:0] == sfence_req_vpn[LevelBits-1:0]));
      asid_match = ~entry_global[e] & (entry_asid[e] == sfence_req_asid);
      sfence_kill[e] = sfence_apply & (~sfence_req_has_vaddr | address_match) &
          (~sfence_req_has_asid | asid_match);
    end
  end

  // Update valid and use bits
  always_comb begin
    logic [DTLB_ENTRIES-1:0] touched;
    entry_valid_next = entry_valid & ~sfence_kill;
    if (install_valid) entry_valid_next = (entry_valid_next & ~install_overlap) | install_write;
    touched = install_write;
    for (int p = 0; p < DTLB_PORTS; p++) begin
      if (lookup_hit[p] && translate) touched = touched | lookup_match[p];
    end
    entry_used_next = (entry_used | touched) & entry_valid_next;
    if (&entry_used_next) entry_used_next = touched;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid <= '0;
      entry_used  <= '0;
    end else begin
      entry_valid <= entry_valid_next;
      entry_used  <= entry_used_next;
    end
  end

  // Write the new entry
  always_ff @(posedge clk) begin
    for (int e = 0; e < DTLB_ENTRIES; e++) begin
      if (install_write[e]) begin
        entry_tag[e]         <= install_tag;
        entry_asid[e]        <= install_asid;
        entry_global[e]      <= install_flags[PTE_G];
        entry_compare_low[e] <= install_compare_low;
        entry_compare_mid[e] <= install_compare_mid;
        entry_ppn[e]         <= install_ppn;
        entry_flags[e]       <= install_flags;
      end
    end
  end

  sfence_state_e sfence_state;

  // Forward SFENCE.VMA to the L2 TLB, then clean the entries when it is done.
  // Cleaning after sfence_done means that no answer given by the L2 TLB
  // before the fence can survive it.
  always_ff @(posedge clk) begin
    if (rst) begin
      sfence_state <= SFENCE_IDLE;
    end else begin
      case (sfence_state)
        SFENCE_IDLE: if (sfence.req_valid) sfence_state <= SFENCE_SEND;
        SFENCE_SEND: begin
          if (sfence_req_ready) sfence_state <= sfence_done ? SFENCE_IDLE : SFENCE_WAIT;
        end
        SFENCE_WAIT: if (sfence_done) sfence_state <= SFENCE_IDLE;
        default: sfence_state <= SFENCE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (sfence_state == SFENCE_IDLE && sfence.req_valid) begin
      sfence_req_has_vaddr <= sfence.req_has_vaddr;
      sfence_req_vpn       <= sfence.req_vpn;
      sfence_req_has_asid  <= sfence.req_has_asid;
      sfence_req_asid      <= sfence.req_asid;
    end
  end

  assign sfence.req_ready = sfence_state == SFENCE_IDLE && !rst;
  assign sfence_req_valid = sfence_state == SFENCE_SEND && !rst;
  assign sfence_apply = sfence_done && !rst &&
      (sfence_state == SFENCE_WAIT || sfence_state == SFENCE_SEND && sfence_req_ready);
  assign sfence.done = sfence_apply;

endmodule
