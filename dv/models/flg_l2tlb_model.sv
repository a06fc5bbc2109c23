// L2 TLB and page walker model

module flg_l2tlb_model
  import flg_pkg::*;
  import flg_tb_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic [SATP_MODE_WIDTH-1:0] satp_mode,

    input  logic                          ptw_req_valid,
    output logic                          ptw_req_ready,
    input  logic [DTLB_MISS_ID_WIDTH-1:0] ptw_req_id,
    input  logic [         VPN_WIDTH-1:0] ptw_req_vpn,
    input  logic [        ASID_WIDTH-1:0] ptw_req_asid,
    output logic                          ptw_resp_valid,
    output logic [DTLB_MISS_ID_WIDTH-1:0] ptw_resp_id,
    output logic [         PPN_WIDTH-1:0] ptw_resp_ppn,
    output logic [  PAGE_LEVEL_WIDTH-1:0] ptw_resp_level,
    output logic [   PTE_FLAGS_WIDTH-1:0] ptw_resp_flags,
    output logic                          ptw_resp_page_fault,
    output logic                          ptw_resp_access_fault,

    input  logic                  sfence_req_valid,
    output logic                  sfence_req_ready,
    input  logic                  sfence_req_has_vaddr,
    input  logic [ VPN_WIDTH-1:0] sfence_req_vpn,
    input  logic                  sfence_req_has_asid,
    input  logic [ASID_WIDTH-1:0] sfence_req_asid,
    output logic                  sfence_done
);

  typedef struct {
    logic [DTLB_MISS_ID_WIDTH-1:0] id;
    logic [VPN_WIDTH-1:0] vpn;
    longint due;
    walk_result_t answer;
    int fence_epoch;
  } pending_t;

  typedef struct {
    walk_result_t answer;
    logic [ASID_WIDTH-1:0] asid;
  } cached_t;

  // Knobs, set by the testbench before traffic
  int ready_pct = 100;
  int sfence_ready_pct = 100;
  int latency_min = 2;
  int latency_max = 12;
  bit in_order = 1'b0;
  int sfence_delay_min = 1;
  int sfence_delay_max = 8;

  // Counters read by the tests
  int requests;
  int answers;
  int stale_answers;
  int fences;
  int fences_done;
  int answers_across_fence;
  int errors;

  flg_page_tables tables;
  pending_t pending[$];
  cached_t cache[logic [VPN_WIDTH+ASID_WIDTH-1:0]];
  bit outstanding[DTLB_MISSES];
  bit fence_pending;
  longint fence_due;
  logic fence_has_vaddr;
  logic [VPN_WIDTH-1:0] fence_vpn;
  logic fence_has_asid;
  logic [ASID_WIDTH-1:0] fence_asid;
  longint cycle;
  bit held_valid;
  logic [DTLB_MISS_ID_WIDTH+VPN_WIDTH+ASID_WIDTH-1:0] held_request;

  function void bind_tables(flg_page_tables tables_in);
    tables = tables_in;
  endfunction

  function void report(string text);
    errors++;
    $display("[%0d] ERROR l2tlb: %s", cycle, text);
  endfunction

  function logic [VPN_WIDTH+ASID_WIDTH-1:0] cache_key(logic [VPN_WIDTH-1:0] vpn,
                                                      logic [ASID_WIDTH-1:0] asid);
    return {vpn, asid};
  endfunction

  // Load one translation into the answer cache without a request
  function void prime(logic [VPN_WIDTH-1:0] vpn, logic [ASID_WIDTH-1:0] asid);
    cached_t entry;
    entry.answer = tables.walk(vpn);
    entry.asid = asid;
    cache[cache_key(vpn, asid)] = entry;
  endfunction

  function bit page_contains(walk_result_t answer, logic [VPN_WIDTH-1:0] cached_vpn,
                             logic [VPN_WIDTH-1:0] vpn);
    int low_bits;
    low_bits = 9 * int'(answer.level);
    return (cached_vpn >> low_bits) == (vpn >> low_bits);
  endfunction

  // Apply a fence to the cached answers
  function void apply_fence();
    logic [VPN_WIDTH+ASID_WIDTH-1:0] keys[$];
    bit match;
    foreach (cache[key]) keys.push_back(key);
    foreach (keys[i]) begin
      match = 1'b1;
      if (fence_has_vaddr)
        match &= page_contains(cache[keys[i]].answer, keys[i][ASID_WIDTH+:VPN_WIDTH], fence_vpn);
      if (fence_has_asid) begin
        match &= cache[keys[i]].asid == fence_asid && !cache[keys[i]].answer.flags[PTE_G];
      end
      if (match) cache.delete(keys[i]);
    end
  endfunction

  // Answer from the cache when present, so an answer can be stale until the fence is applied
  function walk_result_t lookup(logic [VPN_WIDTH-1:0] vpn, logic [ASID_WIDTH-1:0] asid);
    cached_t entry;
    walk_result_t fresh;
    fresh = tables.walk(vpn);
    if (cache.exists(cache_key(vpn, asid))) begin
      if (cache[cache_key(vpn, asid)].answer != fresh) stale_answers++;
      return cache[cache_key(vpn, asid)].answer;
    end
    if (!fresh.page_fault && !fresh.access_fault) begin
      entry.answer = fresh;
      entry.asid = asid;
      cache[cache_key(vpn, asid)] = entry;
    end
    return fresh;
  endfunction

  function void drop_all();
    pending.delete();
    cache.delete();
    foreach (outstanding[i]) outstanding[i] = 1'b0;
    fence_pending = 1'b0;
    held_valid = 1'b0;
  endfunction

  // Take requests of the ending cycle
  function void sample_inputs();
    pending_t entry;
    cycle++;
    if (rst) begin
      if (ptw_req_valid || sfence_req_valid) report("request while in reset");
      drop_all();
      return;
    end

    if (held_valid && ptw_req_valid && {ptw_req_id, ptw_req_vpn, ptw_req_asid} != held_request) begin
      report("request changed while stalled");
    end
    held_valid   = ptw_req_valid && !ptw_req_ready;
    held_request = {ptw_req_id, ptw_req_vpn, ptw_req_asid};

    if (ptw_req_valid && ptw_req_ready) begin
      if (outstanding[ptw_req_id])
        report($sformatf("request id %0d already outstanding", ptw_req_id));
      if (ptw_req_asid !== env.workload.ctx.asid) report("request ASID differs from satp");
      if (!(satp_mode inside {SATP_MODE_SV39, SATP_MODE_SV48}))
        report("request while translation is off");
      else if ((satp_mode == SATP_MODE_SV48) != (tables.levels == 4))
        report("satp mode differs from the page tables");
      outstanding[ptw_req_id] = 1'b1;
      entry.id = ptw_req_id;
      entry.vpn = ptw_req_vpn;
      entry.due = cycle + longint'(urange(latency_min, latency_max));
      entry.answer = lookup(ptw_req_vpn, ptw_req_asid);
      entry.fence_epoch = fences_done;
      pending.push_back(entry);
      requests++;
    end

    if (sfence_req_valid && sfence_req_ready) begin
      if (fence_pending) report("second fence before the first was acknowledged");
      fence_pending = 1'b1;
      fence_due = cycle + longint'(urange(sfence_delay_min, sfence_delay_max));
      fence_has_vaddr = sfence_req_has_vaddr;
      fence_vpn = sfence_req_vpn;
      fence_has_asid = sfence_req_has_asid;
      fence_asid = sfence_req_asid;
      fences++;
    end
  endfunction

  // Drive answers and readies for the next cycle
  function void drive_outputs();
    int chosen;
    ptw_resp_valid = 1'b0;
    sfence_done = 1'b0;
    if (rst) begin
      ptw_req_ready = 1'b0;
      sfence_req_ready = 1'b0;
      return;
    end
    ptw_req_ready = chance(ready_pct);
    sfence_req_ready = !fence_pending && chance(sfence_ready_pct);

    // Pick one due answer
    chosen = -1;
    foreach (pending[i]) begin
      if (pending[i].due <= cycle && (chosen < 0 || (!in_order && chance(30)))) chosen = i;
      if (in_order) break;
    end
    if (chosen >= 0) begin
      ptw_resp_valid = 1'b1;
      ptw_resp_id = pending[chosen].id;
      ptw_resp_level = pending[chosen].answer.level;
      ptw_resp_flags = pending[chosen].answer.flags;
      ptw_resp_page_fault = pending[chosen].answer.page_fault;
      ptw_resp_access_fault = pending[chosen].answer.access_fault;

      // Fill the ignored low PPN bits of a superpage with noise
      ptw_resp_ppn = pending[chosen].answer.ppn |
          (PPN_WIDTH'({$urandom, $urandom}) & ((44'd1 << (9 * int'(pending[chosen].answer.level))) - 1));
      if (pending[chosen].fence_epoch != fences_done) answers_across_fence++;
      outstanding[pending[chosen].id] = 1'b0;
      pending.delete(chosen);
      answers++;
    end

    if (fence_pending && fence_due <= cycle) begin
      apply_fence();
      fences_done++;
      fence_pending = 1'b0;
      sfence_done   = 1'b1;
    end
  endfunction

  // Drive after the falling edge and sample just before the rising edge
  initial begin
    ptw_req_ready = 1'b0;
    ptw_resp_valid = 1'b0;
    ptw_resp_id = '0;
    ptw_resp_ppn = '0;
    ptw_resp_level = '0;
    ptw_resp_flags = '0;
    ptw_resp_page_fault = 1'b0;
    ptw_resp_access_fault = 1'b0;
    sfence_req_ready = 1'b0;
    sfence_done = 1'b0;
    drop_all();
    forever begin
      @(negedge clk);
      drive_outputs();
      #4;
      sample_inputs();
    end
  end

endmodule
