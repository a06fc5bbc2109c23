// DTLB miss slots

module flg_dtlb_miss
  import flg_pkg::*;
#(
    parameter int TAG_BITS = 36
) (
    input logic clk,
    input logic rst,

    // Lookups that missed the entry array
    input  logic [DTLB_PORTS-1:0]                         lookup_miss,
    input  logic [DTLB_PORTS-1:0][         VPN_WIDTH-1:0] lookup_vpn,
    input  logic [ASID_WIDTH-1:0]                         asid,
    output logic [DTLB_PORTS-1:0]                         claim_page_fault,
    output logic [DTLB_PORTS-1:0]                         claim_access_fault,
    output logic [DTLB_PORTS-1:0]                         miss_id_valid,
    output logic [DTLB_PORTS-1:0][DTLB_MISS_ID_WIDTH-1:0] miss_id,

    // Drop every outstanding miss (SFENCE.VMA applied or satp changed)
    input logic drop,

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

    // Entry install
    output logic                        install_valid,
    output logic [        TAG_BITS-1:0] install_tag,
    output logic [      ASID_WIDTH-1:0] install_asid,
    output logic [       PPN_WIDTH-1:0] install_ppn,
    output logic [PAGE_LEVEL_WIDTH-1:0] install_level,
    output logic [ PTE_FLAGS_WIDTH-1:0] install_flags,

    // Refill wake, one slot a cycle
    output logic                          wake_valid,
    output logic [DTLB_MISS_ID_WIDTH-1:0] wake_id
);

  // A slot whose walk faulted holds the fault for the next lookup of its page.
  // If nobody claims it within FaultHoldCycles the slot frees itself, because
  // the load that waited on it may have been flushed.
  localparam int FaultHoldCycles = 64;
  localparam int FaultAgeWidth = $clog2(FaultHoldCycles);

  // Slot state
  logic [       DTLB_MISSES-1:0]                    slot_busy;
  logic [       DTLB_MISSES-1:0]                    slot_sent;
  logic [       DTLB_MISSES-1:0]                    slot_responded;
  logic [       DTLB_MISSES-1:0]                    slot_dropped;
  logic [       DTLB_MISSES-1:0]                    slot_wake_pending;
  logic [       DTLB_MISSES-1:0]                    slot_woken;
  logic [       DTLB_MISSES-1:0]                    slot_page_fault;
  logic [       DTLB_MISSES-1:0]                    slot_access_fault;
  logic [       DTLB_MISSES-1:0][FaultAgeWidth-1:0] slot_fault_age;
  logic [       DTLB_MISSES-1:0][    VPN_WIDTH-1:0] slot_vpn;
  logic [       DTLB_MISSES-1:0][   ASID_WIDTH-1:0] slot_asid;

  // Request presentation
  logic                                             request_active;
  logic [DTLB_MISS_ID_WIDTH-1:0]                    request_slot;

  // Registered response
  logic                                             response_valid;
  logic [DTLB_MISS_ID_WIDTH-1:0]                    response_id;
  logic [         PPN_WIDTH-1:0]                    response_ppn;
  logic [  PAGE_LEVEL_WIDTH-1:0]                    response_level;
  logic [   PTE_FLAGS_WIDTH-1:0]                    response_flags;
  logic                                             response_page_fault;
  logic                                             response_access_fault;

  // Per-cycle events
  logic [        DTLB_PORTS-1:0][  DTLB_MISSES-1:0] port_slot_match;
  logic [        DTLB_PORTS-1:0][  DTLB_MISSES-1:0] port_merge;
  logic [        DTLB_PORTS-1:0][  DTLB_MISSES-1:0] port_claim;
  logic [        DTLB_PORTS-1:0][  DTLB_MISSES-1:0] port_alloc;
  logic [       DTLB_MISSES-1:0]                    slot_alloc;
  logic [       DTLB_MISSES-1:0]                    slot_claimed;
  logic [       DTLB_MISSES-1:0]                    slot_accept;
  logic [       DTLB_MISSES-1:0]                    slot_respond;
  logic [       DTLB_MISSES-1:0]                    slot_wake_now;
  logic [       DTLB_MISSES-1:0]                    slot_presenting;
  logic [       DTLB_MISSES-1:0]                    slot_request_candidate;
  logic [       DTLB_MISSES-1:0]                    slot_release;
  logic [       DTLB_MISSES-1:0]                    slot_silent_release;
  logic                                             response_usable;
  logic                                             response_fault;

  // Find the first set bit of a slot mask
  function automatic logic [DTLB_MISS_ID_WIDTH-1:0] first_slot(input logic [DTLB_MISSES-1:0] mask);
    first_slot = '0;
    for (int s = DTLB_MISSES - 1; s >= 0; s--) begin
      if (mask[s]) first_slot = DTLB_MISS_ID_WIDTH'(s);
    end
  endfunction

  function automatic logic [DTLB_MISSES-1:0] slot_bit(input logic [DTLB_MISS_ID_WIDTH-1:0] id);
    slot_bit = '0;
    slot_bit[id] = 1'b1;
  endfunction

  // Compare each lookup with the live slots. A slot takes new waiters only
  // until its response is applied, because its wake goes out in a later cycle
  // and a waiter that joins after the wake would never be woken.
  always_comb begin
    for (int p = 0; p < DTLB_PORTS; p++) begin
      for (int s = 0; s < DTLB_MISSES; s++) begin
        port_slot_match[p][s] = slot_busy[s] & ~slot_dropped[s] & (slot_vpn[s] == lookup_vpn[p]);
        port_merge[p][s] = port_slot_match[p][s] & ~slot_responded[s];
        port_claim[p][s] = lookup_miss[p] & port_slot_match[p][s] & slot_responded[s] &
            (slot_page_fault[s] | slot_access_fault[s]);
      end
      claim_page_fault[p]   = |(port_claim[p] & slot_page_fault);
      claim_access_fault[p] = |(port_claim[p] & slot_access_fault) & ~claim_page_fault[p];
    end
  end

  // Place new misses for one pattern of lookup misses
  // Ports missing on the same page share one new slot, and free slots go to new misses in port
  // order. A port's placement depends only on its own miss and those of the lower ports.
  typedef struct packed {
    logic [DTLB_PORTS-1:0][DTLB_MISSES-1:0] alloc;
    logic [DTLB_PORTS-1:0][DTLB_MISSES-1:0] slot;
  } placement_t;

  localparam int MissPatterns = 2 ** DTLB_PORTS;

  logic [DTLB_PORTS-1:0] port_unserved;
  logic                  same_page_10;
  logic                  same_page_20;
  logic                  same_page_21;

  assign same_page_10 = lookup_vpn[1] == lookup_vpn[0];
  assign same_page_20 = lookup_vpn[2] == lookup_vpn[0];
  assign same_page_21 = lookup_vpn[2] == lookup_vpn[1];

  always_comb begin
    for (int p = 0; p < DTLB_PORTS; p++) begin
      port_unserved[p] = ~|port_merge[p] & ~|(port_slot_match[p] & slot_responded &
                                              (slot_page_fault | slot_access_fault));
    end
  end

  function automatic placement_t place(input logic [DTLB_PORTS-1:0] miss);
    logic [DTLB_PORTS-1:0] needs;
    logic [DTLB_PORTS-1:0] fresh;
    logic [DTLB_MISSES-1:0] free;
    placement_t result;
    needs = miss & port_unserved;
    fresh[0] = needs[0];
    fresh[1] = needs[1] & ~(needs[0] & same_page_10);
    fresh[2] = needs[2] & ~(needs[0] & same_page_20) & ~(needs[1] & same_page_21);
    free = ~slot_busy;
    for (int p = 0; p < DTLB_PORTS; p++) begin
      result.alloc[p] = '0;
      if (fresh[p] && free != '0) begin
        result.alloc[p] = slot_bit(first_slot(free));
        free = free & ~result.alloc[p];
      end
      result.slot[p] = port_merge[p] | result.alloc[p];
    end
    if (needs[1] && !fresh[1]) result.slot[1] = result.alloc[0];
    if (needs[2] && !fresh[2]) begin
      if (needs[0] && same_page_20) begin
        result.slot[2] = result.alloc[0];
      end else begin
        result.slot[2] = result.slot[1];
      end
    end
    return result;
  endfunction

  // Work out every pattern ahead of the CAM result
  placement_t [MissPatterns-1:0] pattern_placement;

  always_comb begin
    for (int k = 0; k < MissPatterns; k++) begin
      pattern_placement[k] = place(DTLB_PORTS'(k));
    end
  end

  // Hand free slots to the misses seen
  always_comb begin
    port_alloc = pattern_placement[lookup_miss].alloc;
    slot_alloc = port_alloc[0] | port_alloc[1] | port_alloc[2];
  end

  // Return the slot id of each miss
  // The id is chosen last by the misses of this port and the lower ones, so the CAM result
  // passes only that mux on its way to the load pipe.
  always_comb begin
    for (int p = 0; p < DTLB_PORTS; p++) begin
      logic [DTLB_PORTS-1:0] seen;
      logic [MissPatterns-1:0][DTLB_MISS_ID_WIDTH-1:0] pattern_id;
      logic [MissPatterns-1:0] pattern_found;
      for (int k = 0; k < MissPatterns; k++) begin
        pattern_id[k] = first_slot(pattern_placement[k].slot[p]);
        pattern_found[k] = |pattern_placement[k].slot[p];
      end
      seen = lookup_miss & DTLB_PORTS'((1 << (p + 1)) - 1);
      miss_id_valid[p] = lookup_miss[p] & ~|port_claim[p] & pattern_found[seen];
      miss_id[p] = pattern_id[seen];
    end
  end

  // Present one request at a time, held until the L2 TLB takes it
  always_comb begin
    slot_presenting = '0;
    if (request_active) slot_presenting = slot_bit(request_slot);
    slot_accept = slot_presenting & {DTLB_MISSES{ptw_req_ready}};
    slot_request_candidate = slot_busy & ~slot_sent & ~slot_dropped & ~slot_presenting;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      request_active <= 1'b0;
      request_slot   <= '0;
    end else if (!request_active || ptw_req_ready) begin
      request_active <= |slot_request_candidate;
      request_slot   <= first_slot(slot_request_candidate);
    end
  end

  assign ptw_req_valid = request_active & ~rst;
  assign ptw_req_id    = request_slot;
  assign ptw_req_vpn   = slot_vpn[request_slot];
  assign ptw_req_asid  = slot_asid[request_slot];

  // Register the response
  always_ff @(posedge clk) begin
    if (rst) begin
      response_valid <= 1'b0;
    end else begin
      response_valid <= ptw_resp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ptw_resp_valid) begin
      response_id           <= ptw_resp_id;
      response_ppn          <= ptw_resp_ppn;
      response_level        <= ptw_resp_level;
      response_flags        <= ptw_resp_flags;
      response_page_fault   <= ptw_resp_page_fault;
      response_access_fault <= ptw_resp_access_fault;
    end
  end

  // Apply the response unless its slot was dropped
  always_comb begin
    slot_respond = '0;
    if (response_valid) slot_respond = slot_bit(response_id);
    slot_respond    = slot_respond & slot_busy & slot_sent & ~slot_responded;
    response_usable = |(slot_respond & ~slot_dropped) & ~drop;
    response_fault  = response_page_fault | response_access_fault;
  end

  assign install_valid = response_usable & ~response_fault;
  assign install_tag = slot_vpn[response_id][TAG_BITS-1:0];
  assign install_asid = slot_asid[response_id];
  assign install_ppn = response_ppn;
  assign install_level = response_level;
  assign install_flags = response_flags;

  // Wake the lowest pending slot. A slot that frees after its wake (a held
  // fault, or a dropped walk whose response came late) wakes again when no
  // other wake is sent, because loads that got no slot wait for any wake.
  assign wake_valid = (|slot_wake_pending | |slot_silent_release) & ~rst;
  assign wake_id = (slot_wake_pending != '0) ? first_slot(
      slot_wake_pending
  ) : first_slot(
      slot_silent_release
  );

  always_comb begin
    slot_wake_now = '0;
    if (slot_wake_pending != '0) slot_wake_now = slot_bit(first_slot(slot_wake_pending));
    slot_claimed = port_claim[0] | port_claim[1] | port_claim[2];
  end

  // Update the slots
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_busy <= '0;
    end else begin
      slot_busy <= (slot_busy & ~slot_release) | slot_alloc;
    end
  end

  always_comb begin
    for (int s = 0; s < DTLB_MISSES; s++) begin
      logic woken;
      logic holds_fault;
      logic awaits_response;
      woken = slot_woken[s] | slot_wake_now[s];
      holds_fault = (slot_page_fault[s] | slot_access_fault[s]) & ~slot_claimed[s] & ~drop &
          (slot_fault_age[s] != FaultAgeWidth'(FaultHoldCycles - 1));
      awaits_response = (slot_sent[s] | slot_presenting[s]) & ~slot_responded[s] & ~slot_respond[s];
      slot_release[s] = slot_busy[s] & woken & ~holds_fault & ~awaits_response;
      slot_silent_release[s] = slot_busy[s] & slot_woken[s] & ~holds_fault & ~awaits_response;
    end
  end

  for (genvar s = 0; s < DTLB_MISSES; s++) begin : g_slot
    logic drop_here;
    logic fault_here;
    assign drop_here  = drop & slot_busy[s];
    assign fault_here = slot_respond[s] & ~slot_dropped[s] & ~drop & response_fault;

    // Capture the page at allocation
    always_ff @(posedge clk) begin
      if (slot_alloc[s]) begin
        slot_vpn[s]  <= lookup_vpn[first_port(port_alloc, DTLB_MISS_ID_WIDTH'(s))];
        slot_asid[s] <= asid;
      end
    end

    // Track the walk
    always_ff @(posedge clk) begin
      if (rst) begin
        slot_sent[s]      <= 1'b0;
        slot_responded[s] <= 1'b0;
        slot_dropped[s]   <= 1'b0;
      end else if (slot_alloc[s]) begin
        slot_sent[s]      <= 1'b0;
        slot_responded[s] <= 1'b0;
        slot_dropped[s]   <= 1'b0;
      end else if (slot_busy[s]) begin
        slot_sent[s]      <= slot_sent[s] | slot_accept[s];
        slot_responded[s] <= slot_responded[s] | slot_respond[s];
        slot_dropped[s]   <= slot_dropped[s] | drop_here;
      end
    end

    // Queue the wake at the response or at the drop
    always_ff @(posedge clk) begin
      if (rst) begin
        slot_wake_pending[s] <= 1'b0;
        slot_woken[s]        <= 1'b0;
      end else if (slot_alloc[s]) begin
        slot_wake_pending[s] <= 1'b0;
        slot_woken[s]        <= 1'b0;
      end else if (slot_busy[s]) begin
        slot_wake_pending[s] <= (slot_wake_pending[s] & ~slot_wake_now[s]) |
            (~slot_woken[s] & ~slot_wake_pending[s] &
             (drop_here | slot_respond[s] & ~slot_dropped[s]));
        slot_woken[s] <= slot_woken[s] | slot_wake_now[s];
      end
    end

    // Hold a walk fault until claimed, aged out or dropped
    always_ff @(posedge clk) begin
      if (rst) begin
        slot_page_fault[s]   <= 1'b0;
        slot_access_fault[s] <= 1'b0;
        slot_fault_age[s]    <= '0;
      end else if (slot_alloc[s]) begin
        slot_page_fault[s]   <= 1'b0;
        slot_access_fault[s] <= 1'b0;
        slot_fault_age[s]    <= '0;
      end else if (fault_here) begin
        slot_page_fault[s]   <= response_page_fault;
        slot_access_fault[s] <= response_access_fault & ~response_page_fault;
        slot_fault_age[s]    <= '0;
      end else if (slot_page_fault[s] || slot_access_fault[s]) begin
        if (slot_claimed[s] || drop ||
            slot_fault_age[s] == FaultAgeWidth'(FaultHoldCycles - 1)) begin
          slot_page_fault[s]   <= 1'b0;
          slot_access_fault[s] <= 1'b0;
        end
        slot_fault_age[s] <= slot_fault_age[s] + 1'b1;
      end
    end
  end

  // Find the port whose allocation took a given slot
  function automatic int first_port(input logic [DTLB_PORTS-1:0][DTLB_MISSES-1:0] alloc,
                                    input logic [DTLB_MISS_ID_WIDTH-1:0] slot);
    first_port = 0;
    for (int p = DTLB_PORTS - 1; p >= 0; p--) begin
      if (alloc[p][slot]) first_port = p;
    end
  endfunction

endmodule
