// Flagler-LSU unit interfaces

// DTLB lookup, one per load pipe and one for the store-address pipe (TLB stage)
interface flg_tlb_lookup_if;
  import flg_pkg::*;

  // Request, combinational in the TLB stage
  logic                          valid;
  logic [          VA_WIDTH-1:0] va;
  logic                          is_store;

  // Result in the same cycle
  logic                          hit;
  logic                          miss;
  logic                          miss_id_valid;
  logic [DTLB_MISS_ID_WIDTH-1:0] miss_id;
  logic                          page_fault;
  logic                          access_fault;
  logic [         PPN_WIDTH-1:0] ppn;

  modport requester(
      output valid,
      output va,
      output is_store,
      input hit,
      input miss,
      input miss_id_valid,
      input miss_id,
      input page_fault,
      input access_fault,
      input ppn
  );

  modport dtlb(
      input valid,
      input va,
      input is_store,
      output hit,
      output miss,
      output miss_id_valid,
      output miss_id,
      output page_fault,
      output access_fault,
      output ppn
  );
endinterface

// Load pipe to L1 data cache, one per load pipe
interface flg_dc_load_if;
  import flg_pkg::*;

  // AG stage: bank request, tag and way-predictor read launch
  logic                      ag_valid;
  logic [     SET_WIDTH-1:0] ag_set;
  logic [    BANK_WIDTH-1:0] ag_bank;
  logic [LANES_PER_BANK-1:0] ag_lane_mask;
  logic                      ag_grant;

  // TLB stage: way prediction and single-way data read
  logic                      tlb_valid;
  logic [      VA_WIDTH-1:0] tlb_va;
  logic                      tlb_no_read;
  logic                      tlb_cancel;

  // DATA stage: tag compare against the translated address
  logic                      data_valid;
  logic [     TAG_WIDTH-1:0] data_ptag;
  logic                      data_hit;
  logic [     WAY_WIDTH-1:0] data_way;
  logic                      data_mispredict;
  logic [               2:0] data_state;

  // WB stage: read data, one cycle later after a mispredict
  logic                      wb_data_valid;
  logic [    WORD_WIDTH-1:0] wb_data;

  modport pipe(
      output ag_valid,
      output ag_set,
      output ag_bank,
      output ag_lane_mask,
      input ag_grant,
      output tlb_valid,
      output tlb_va,
      output tlb_no_read,
      input tlb_cancel,
      output data_valid,
      output data_ptag,
      input data_hit,
      input data_way,
      input data_mispredict,
      input data_state,
      input wb_data_valid,
      input wb_data
  );

  modport dcache(
      input ag_valid,
      input ag_set,
      input ag_bank,
      input ag_lane_mask,
      output ag_grant,
      input tlb_valid,
      input tlb_va,
      input tlb_no_read,
      output tlb_cancel,
      input data_valid,
      input data_ptag,
      output data_hit,
      output data_way,
      output data_mispredict,
      output data_state,
      output wb_data_valid,
      output wb_data
  );
endinterface

// Load pipe to miss handling, one per load pipe
interface flg_miss_if;
  import flg_pkg::*;

  // DATA stage: a live load with its translated line, and whether the tags missed
  logic                         lookup_valid;
  logic                         lookup_miss;
  logic [  LINE_ADDR_WIDTH-1:0] lookup_line;
  logic [        SET_WIDTH-1:0] lookup_set;
  logic [PARTIAL_TAG_WIDTH-1:0] lookup_va_hash;

  // WB stage: registered answer for a miss
  logic                         result_valid;
  logic                         result_allocated;
  logic                         result_merged;
  logic                         result_full;
  logic [    MSHR_ID_WIDTH-1:0] result_mshr_id;

  modport pipe(
      output lookup_valid,
      output lookup_miss,
      output lookup_line,
      output lookup_set,
      output lookup_va_hash,
      input result_valid,
      input result_allocated,
      input result_merged,
      input result_full,
      input result_mshr_id
  );

  modport mshr(
      input lookup_valid,
      input lookup_miss,
      input lookup_line,
      input lookup_set,
      input lookup_va_hash,
      output result_valid,
      output result_allocated,
      output result_merged,
      output result_full,
      output result_mshr_id
  );
endinterface

// Load pipe to load queue, one per load pipe
interface flg_lq_pipe_if #(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48
);
  import flg_pkg::*;
  localparam int LqIndexWidth = $clog2(LQ_ENTRIES);
  localparam int SqPosWidth = $clog2(SQ_ENTRIES) + 1;

  // AG stage: fields of the issued entry, or of the replay that the LQ presents
  logic [      LqIndexWidth-1:0]                      ag_lq_index;
  logic                                               ag_lq_wrap;
  logic [        SIZE_WIDTH-1:0]                      ag_size;
  logic                                               ag_unsigned;
  logic [        DEST_WIDTH-1:0]                      ag_dest;
  logic [      ROB_ID_WIDTH-1:0]                      ag_rob_id;
  logic [        SqPosWidth-1:0]                      ag_sq_tail;
  logic                                               ag_atomic;

  // Replay: claim the pipe for the next cycle, then present the load
  logic                                               replay_claim;
  logic                                               replay_valid;
  logic [      LqIndexWidth-1:0]                      replay_lq_index;
  logic [          VA_WIDTH-1:0]                      replay_va;
  logic                                               replay_alias_flip;
  logic                                               replay_fault;
  logic                                               replay_alias_flip2;
  logic                                               replay_split_clean;
  logic                                               replay_fault_second;
  logic                                               replay_split_slow;

  // WB stage: outcome of one pass
  logic                                               wb_valid;
  logic [      LqIndexWidth-1:0]                      wb_lq_index;
  logic [LOAD_OUTCOME_WIDTH-1:0]                      wb_outcome;
  logic [     MSHR_ID_WIDTH-1:0]                      wb_wait_id;
  logic                                               wb_wait_any;
  logic [        SqPosWidth-1:0]                      wb_wait_sq_pos;
  logic [          VA_WIDTH-1:0]                      wb_va;
  logic [          PA_WIDTH-1:0]                      wb_pa;
  logic                                               wb_alias_flip;
  logic                                               wb_fwd_any;
  logic [        SqPosWidth-1:0]                      wb_fwd_oldest;
  logic [    BYTES_PER_WORD-1:0]                      wb_fwd_mask;
  logic [    BYTES_PER_WORD-1:0]                      wb_byte_mask;
  logic                                               wb_atomic_fault;
  logic [       CAUSE_WIDTH-1:0]                      wb_cause;

  // WB stage: second part of a split load
  logic                                               wb_split;
  logic                                               wb_split_checked;
  logic                                               wb_wait_second;
  logic [   WORD_ADDR_WIDTH-1:0]                      wb_word2;
  logic [    BYTES_PER_WORD-1:0]                      wb_byte_mask2;
  logic [    BYTES_PER_WORD-1:0]                      wb_fwd_mask2;
  logic                                               wb_alias_flip2;
  logic                                               wb_split_slow;

  // AG stage: the issued load is tied to an older store. TLB stage: a load parked at issue.
  logic                                               ag_dependence;
  logic                                               park_valid;
  logic [      LqIndexWidth-1:0]                      park_lq_index;
  logic [          VA_WIDTH-1:0]                      park_va;

  // Loads in the TLB, DATA and WB stages and a held split part, for the marks and the checker
  logic [PIPE_SEARCH_STAGES-1:0]                      stage_valid;
  logic [PIPE_SEARCH_STAGES-1:0][   LqIndexWidth-1:0] stage_lq_index;
  logic [PIPE_SEARCH_STAGES-1:0][WORD_ADDR_WIDTH-1:0] stage_word;
  logic [PIPE_SEARCH_STAGES-1:0][ BYTES_PER_WORD-1:0] stage_byte_mask;

  modport pipe(
      output ag_lq_index,
      input ag_lq_wrap,
      input ag_size,
      input ag_unsigned,
      input ag_dest,
      input ag_rob_id,
      input ag_sq_tail,
      input ag_atomic,
      input replay_claim,
      input replay_valid,
      input replay_lq_index,
      input replay_va,
      input replay_alias_flip,
      input replay_fault,
      input replay_alias_flip2,
      input replay_split_clean,
      input replay_fault_second,
      input replay_split_slow,
      output wb_valid,
      output wb_lq_index,
      output wb_outcome,
      output wb_wait_id,
      output wb_wait_any,
      output wb_wait_sq_pos,
      output wb_va,
      output wb_pa,
      output wb_alias_flip,
      output wb_fwd_any,
      output wb_fwd_oldest,
      output wb_fwd_mask,
      output wb_byte_mask,
      input ag_dependence,
      output park_valid,
      output park_lq_index,
      output park_va,
      output wb_atomic_fault,
      output wb_cause,
      output wb_split,
      output wb_split_checked,
      output wb_wait_second,
      output wb_word2,
      output wb_byte_mask2,
      output wb_fwd_mask2,
      output wb_alias_flip2,
      output wb_split_slow,
      output stage_valid,
      output stage_lq_index,
      output stage_word,
      output stage_byte_mask
  );

  modport lq(
      input ag_lq_index,
      output ag_lq_wrap,
      output ag_size,
      output ag_unsigned,
      output ag_dest,
      output ag_rob_id,
      output ag_sq_tail,
      output ag_atomic,
      output replay_claim,
      output replay_valid,
      output replay_lq_index,
      output replay_va,
      output replay_alias_flip,
      output replay_fault,
      output replay_alias_flip2,
      output replay_split_clean,
      output replay_fault_second,
      output replay_split_slow,
      input wb_valid,
      input wb_lq_index,
      input wb_outcome,
      input wb_wait_id,
      input wb_wait_any,
      input wb_wait_sq_pos,
      input wb_va,
      input wb_pa,
      input wb_alias_flip,
      input wb_fwd_any,
      input wb_fwd_oldest,
      input wb_fwd_mask,
      input wb_byte_mask,
      output ag_dependence,
      input park_valid,
      input park_lq_index,
      input park_va,
      input wb_atomic_fault,
      input wb_cause,
      input wb_split,
      input wb_split_checked,
      input wb_wait_second,
      input wb_word2,
      input wb_byte_mask2,
      input wb_fwd_mask2,
      input wb_alias_flip2,
      input wb_split_slow,
      input stage_valid,
      input stage_lq_index,
      input stage_word,
      input stage_byte_mask
  );
endinterface

// Wake events broadcast to the load queue
interface flg_lq_wake_if;
  import flg_pkg::*;

  // DTLB miss slot refilled or dropped
  logic                          tlb_refill_valid;
  logic [DTLB_MISS_ID_WIDTH-1:0] tlb_refill_id;

  // MSHR line readable, or MSHR cancelled; waiters replay
  logic                          fill_valid;
  logic [     MSHR_ID_WIDTH-1:0] fill_mshr_id;
  logic                          fill_error;
  logic                          fill_alias;

  // New MSHR, so waiting loads for its line join it
  logic                          alloc_valid;
  logic [     MSHR_ID_WIDTH-1:0] alloc_mshr_id;
  logic [   LINE_ADDR_WIDTH-1:0] alloc_line;

  // Line invalidated or evicted, so completed loads of it are marked
  logic                          lost_valid;
  logic                          lost_snoop;
  logic [   LINE_ADDR_WIDTH-1:0] lost_line;

  modport tlb(output tlb_refill_valid, output tlb_refill_id);

  modport mshr(
      output fill_valid,
      output fill_mshr_id,
      output fill_error,
      output fill_alias,
      output alloc_valid,
      output alloc_mshr_id,
      output alloc_line,
      output lost_valid,
      output lost_snoop,
      output lost_line
  );

  modport lq(
      input tlb_refill_valid,
      input tlb_refill_id,
      input fill_valid,
      input fill_mshr_id,
      input fill_error,
      input fill_alias,
      input alloc_valid,
      input alloc_mshr_id,
      input alloc_line,
      input lost_valid,
      input lost_snoop,
      input lost_line
  );
endinterface

// Direct hand-over of a free MSHR to the oldest load waiting for one
interface flg_handover_if #(
    parameter int LQ_ENTRIES = 72
);
  import flg_pkg::*;
  localparam int LqIndexWidth = $clog2(LQ_ENTRIES);

  logic                         valid;
  logic [     LqIndexWidth-1:0] lq_index;
  logic [  LINE_ADDR_WIDTH-1:0] line;
  logic [        SET_WIDTH-1:0] set;
  logic [PARTIAL_TAG_WIDTH-1:0] va_hash;
  logic                         accept;

  logic                         done_valid;
  logic [     LqIndexWidth-1:0] done_lq_index;
  logic                         done_present;
  logic [    MSHR_ID_WIDTH-1:0] done_mshr_id;

  // ROB-oldest load waiting on an MSHR, for the held grant acknowledgement
  logic                         oldest_valid;
  logic [    MSHR_ID_WIDTH-1:0] oldest_mshr_id;

  modport lq(
      output valid,
      output lq_index,
      output line,
      output set,
      output va_hash,
      input accept,
      input done_valid,
      input done_lq_index,
      input done_present,
      input done_mshr_id,
      output oldest_valid,
      output oldest_mshr_id
  );

  modport mshr(
      input valid,
      input lq_index,
      input line,
      input set,
      input va_hash,
      output accept,
      output done_valid,
      output done_lq_index,
      output done_present,
      output done_mshr_id,
      input oldest_valid,
      input oldest_mshr_id
  );
endinterface

// Miss handling to L1 arrays: probes, victims, fills, line reads and state writes
interface flg_dc_fill_if;
  import flg_pkg::*;

  // Tag probe of both alias sets (ready this cycle, result next cycle)
  logic                         probe_valid;
  logic                         probe_snoop;
  logic [        SET_WIDTH-1:0] probe_set;
  logic [        TAG_WIDTH-1:0] probe_ptag;
  logic                         probe_ready;
  logic                         probe_resp_valid;
  logic                         probe_resp_hit;
  logic [        SET_WIDTH-1:0] probe_resp_set;
  logic [        WAY_WIDTH-1:0] probe_resp_way;
  logic [                  2:0] probe_resp_state;
  logic                         probe_resp_locked;

  // Victim choice for a new MSHR (same cycle); the way turns fill-pending when taken
  logic                         victim_valid;
  logic [        SET_WIDTH-1:0] victim_set;
  logic                         victim_take;
  logic                         victim_ready;
  logic [        WAY_WIDTH-1:0] victim_way;
  logic [                  2:0] victim_state;
  logic [        TAG_WIDTH-1:0] victim_ptag;

  // Line state, tag and lock update
  logic                         state_valid;
  logic [        SET_WIDTH-1:0] state_set;
  logic [        WAY_WIDTH-1:0] state_way;
  logic [                  2:0] state_value;
  logic                         state_write_tag;
  logic                         state_write_state;
  logic [        TAG_WIDTH-1:0] state_ptag;
  logic [PARTIAL_TAG_WIDTH-1:0] state_va_hash;
  logic                         state_lock_set;
  logic                         state_lock_clear;
  logic                         state_ready;

  // Fill data write, one beat of four banks
  logic                         fill_valid;
  logic [        SET_WIDTH-1:0] fill_set;
  logic [        WAY_WIDTH-1:0] fill_way;
  logic                         fill_beat;
  logic [       BEAT_WIDTH-1:0] fill_data;
  logic                         fill_urgent;
  logic                         fill_ready;

  // Line read for writebacks and snoop data, one beat of four banks
  logic                         read_valid;
  logic                         read_snoop;
  logic [        SET_WIDTH-1:0] read_set;
  logic [        WAY_WIDTH-1:0] read_way;
  logic                         read_beat;
  logic                         read_ready;
  logic                         read_resp_valid;
  logic                         read_resp_beat;
  logic [       BEAT_WIDTH-1:0] read_resp_data;

  modport mshr(
      output probe_valid,
      output probe_snoop,
      output probe_set,
      output probe_ptag,
      input probe_ready,
      input probe_resp_valid,
      input probe_resp_hit,
      input probe_resp_set,
      input probe_resp_way,
      input probe_resp_state,
      input probe_resp_locked,
      output victim_valid,
      output victim_set,
      output victim_take,
      input victim_ready,
      input victim_way,
      input victim_state,
      input victim_ptag,
      output state_valid,
      output state_set,
      output state_way,
      output state_value,
      output state_write_tag,
      output state_write_state,
      output state_ptag,
      output state_va_hash,
      output state_lock_set,
      output state_lock_clear,
      input state_ready,
      output fill_valid,
      output fill_set,
      output fill_way,
      output fill_beat,
      output fill_data,
      output fill_urgent,
      input fill_ready,
      output read_valid,
      output read_snoop,
      output read_set,
      output read_way,
      output read_beat,
      input read_ready,
      input read_resp_valid,
      input read_resp_beat,
      input read_resp_data
  );

  modport dcache(
      input probe_valid,
      input probe_snoop,
      input probe_set,
      input probe_ptag,
      output probe_ready,
      output probe_resp_valid,
      output probe_resp_hit,
      output probe_resp_set,
      output probe_resp_way,
      output probe_resp_state,
      output probe_resp_locked,
      input victim_valid,
      input victim_set,
      input victim_take,
      output victim_ready,
      output victim_way,
      output victim_state,
      output victim_ptag,
      input state_valid,
      input state_set,
      input state_way,
      input state_value,
      input state_write_tag,
      input state_write_state,
      input state_ptag,
      input state_va_hash,
      input state_lock_set,
      input state_lock_clear,
      output state_ready,
      input fill_valid,
      input fill_set,
      input fill_way,
      input fill_beat,
      input fill_data,
      input fill_urgent,
      output fill_ready,
      input read_valid,
      input read_snoop,
      input read_set,
      input read_way,
      input read_beat,
      output read_ready,
      output read_resp_valid,
      output read_resp_beat,
      output read_resp_data
  );
endinterface

// Store buffer to L1 arrays: tag-only probe and lane write
interface flg_dc_store_if;
  import flg_pkg::*;

  // Tag probe of both alias sets (ready this cycle, result next cycle)
  logic                      probe_valid;
  logic [     SET_WIDTH-1:0] probe_set;
  logic [     TAG_WIDTH-1:0] probe_ptag;
  logic                      probe_urgent;
  logic                      probe_ready;
  logic                      probe_resp_valid;
  logic                      probe_resp_hit;
  logic [     SET_WIDTH-1:0] probe_resp_set;
  logic [     WAY_WIDTH-1:0] probe_resp_way;
  logic [               2:0] probe_resp_state;

  // Whole-lane write into a line held in M or E (E becomes M)
  logic                      write_valid;
  logic [     SET_WIDTH-1:0] write_set;
  logic [     WAY_WIDTH-1:0] write_way;
  logic [    BANK_WIDTH-1:0] write_bank;
  logic [LANES_PER_BANK-1:0] write_lane_mask;
  logic [    WORD_WIDTH-1:0] write_data;
  logic                      write_urgent;
  logic                      write_ready;

  // Merge read of one lane pair; the write slot two cycles later is reserved with it
  logic                      merge_valid;
  logic [     SET_WIDTH-1:0] merge_set;
  logic [     WAY_WIDTH-1:0] merge_way;
  logic [    BANK_WIDTH-1:0] merge_bank;
  logic                      merge_urgent;
  logic                      merge_ready;
  logic                      merge_resp_valid;
  logic [    WORD_WIDTH-1:0] merge_resp_data;

  // Line the next write or merge read will name, if the current one is taken
  logic [     SET_WIDTH-1:0] next_set;
  logic [     WAY_WIDTH-1:0] next_way;

  modport store(
      output probe_valid,
      output probe_set,
      output probe_ptag,
      output probe_urgent,
      input probe_ready,
      input probe_resp_valid,
      input probe_resp_hit,
      input probe_resp_set,
      input probe_resp_way,
      input probe_resp_state,
      output write_valid,
      output write_set,
      output write_way,
      output write_bank,
      output write_lane_mask,
      output write_data,
      output write_urgent,
      input write_ready,
      output merge_valid,
      output merge_set,
      output merge_way,
      output merge_bank,
      output merge_urgent,
      input merge_ready,
      input merge_resp_valid,
      input merge_resp_data,
      output next_set,
      output next_way
  );

  modport dcache(
      input probe_valid,
      input probe_set,
      input probe_ptag,
      input probe_urgent,
      output probe_ready,
      output probe_resp_valid,
      output probe_resp_hit,
      output probe_resp_set,
      output probe_resp_way,
      output probe_resp_state,
      input write_valid,
      input write_set,
      input write_way,
      input write_bank,
      input write_lane_mask,
      input write_data,
      input write_urgent,
      output write_ready,
      input merge_valid,
      input merge_set,
      input merge_way,
      input merge_bank,
      input merge_urgent,
      output merge_ready,
      output merge_resp_valid,
      output merge_resp_data,
      input next_set,
      input next_way
  );
endinterface

// Load pipe to store-to-load forwarding over the SQ and SB, one per load pipe
interface flg_stlf_if #(
    parameter int SQ_ENTRIES = 48
);
  import flg_pkg::*;
  localparam int SqPosWidth = $clog2(SQ_ENTRIES) + 1;

  // TLB stage: page-offset match against older stores
  logic                         tlb_valid;
  logic [PAGE_OFFSET_WIDTH-1:0] tlb_page_offset;
  logic [   BYTES_PER_WORD-1:0] tlb_byte_mask;
  logic [       SqPosWidth-1:0] tlb_sq_tail;
  logic                         tlb_no_read;

  // DATA stage: physical match and per-byte selection
  logic                         data_valid;
  logic [         PA_WIDTH-1:0] data_pa;

  // WB stage: registered forwarding result
  logic [   BYTES_PER_WORD-1:0] wb_fwd_mask;
  logic [       WORD_WIDTH-1:0] wb_fwd_data;
  logic                         wb_fwd_any;
  logic [       SqPosWidth-1:0] wb_fwd_oldest;
  logic                         wb_wait;
  logic [       SqPosWidth-1:0] wb_wait_sq_pos;

  // Store address resolving in this cycle, for the loads already past the TLB-stage match
  logic                         resolve_valid;
  logic                         resolve_forwards;
  logic [  WORD_ADDR_WIDTH-1:0] resolve_word;
  logic [   BYTES_PER_WORD-1:0] resolve_byte_mask;
  logic [       SqPosWidth-1:0] resolve_sq_pos;

  // Store address that can resolve in the next cycle, for the WB-stage match a cycle ahead
  logic                         ahead_valid;
  logic [  PAGE_WORD_WIDTH-1:0] ahead_page_word;
  logic [   BYTES_PER_WORD-1:0] ahead_byte_mask;
  logic [       SqPosWidth-1:0] ahead_sq_pos;

  modport pipe(
      output tlb_valid,
      output tlb_page_offset,
      output tlb_byte_mask,
      output tlb_sq_tail,
      input tlb_no_read,
      output data_valid,
      output data_pa,
      input wb_fwd_mask,
      input wb_fwd_data,
      input wb_fwd_any,
      input wb_fwd_oldest,
      input wb_wait,
      input wb_wait_sq_pos,
      input resolve_valid,
      input resolve_forwards,
      input resolve_word,
      input resolve_byte_mask,
      input resolve_sq_pos,
      input ahead_valid,
      input ahead_page_word,
      input ahead_byte_mask,
      input ahead_sq_pos
  );

  modport stlf(
      input tlb_valid,
      input tlb_page_offset,
      input tlb_byte_mask,
      input tlb_sq_tail,
      output tlb_no_read,
      input data_valid,
      input data_pa,
      output wb_fwd_mask,
      output wb_fwd_data,
      output wb_fwd_any,
      output wb_fwd_oldest,
      output wb_wait,
      output wb_wait_sq_pos,
      output resolve_valid,
      output resolve_forwards,
      output resolve_word,
      output resolve_byte_mask,
      output resolve_sq_pos,
      output ahead_valid,
      output ahead_page_word,
      output ahead_byte_mask,
      output ahead_sq_pos
  );
endinterface

// Store-address resolution search over younger loads, and store data arrival
interface flg_order_if #(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48
);
  import flg_pkg::*;
  localparam int LqIndexWidth = $clog2(LQ_ENTRIES);
  localparam int SqPosWidth = $clog2(SQ_ENTRIES) + 1;

  // Store-address pipe, third cycle
  logic                       search_valid;
  logic [WORD_ADDR_WIDTH-1:0] search_word;
  logic [ BYTES_PER_WORD-1:0] search_byte_mask;
  logic [     SqPosWidth-1:0] search_sq_pos;

  // Fourth cycle: oldest violating load
  logic                       violation_valid;
  logic [   LqIndexWidth-1:0] violation_lq_index;
  logic [   ROB_ID_WIDTH-1:0] violation_rob_id;

  // Store data written while its address was known, so loads waiting for it can replay
  logic                       data_ready_valid;
  logic [     SqPosWidth-1:0] data_ready_sq_pos;

  // Store address resolved while its data was already written, or faulted
  logic                       addr_ready_valid;
  logic [     SqPosWidth-1:0] addr_ready_sq_pos;

  // SQ head position, so the LQ knows which stores have left the SQ
  logic [     SqPosWidth-1:0] sq_head;

  // Marked loads: one exposed by a load completing now, and the oldest one
  logic                       expose_valid;
  logic [   ROB_ID_WIDTH-1:0] expose_rob_id;
  logic                       marked_valid;
  logic [   ROB_ID_WIDTH-1:0] marked_rob_id;

  modport sq(
      output search_valid,
      output search_word,
      output search_byte_mask,
      output search_sq_pos,
      input violation_valid,
      input violation_lq_index,
      input violation_rob_id,
      output data_ready_valid,
      output data_ready_sq_pos,
      output addr_ready_valid,
      output addr_ready_sq_pos,
      output sq_head,
      input expose_valid,
      input expose_rob_id,
      input marked_valid,
      input marked_rob_id
  );

  modport lq(
      input search_valid,
      input search_word,
      input search_byte_mask,
      input search_sq_pos,
      output violation_valid,
      output violation_lq_index,
      output violation_rob_id,
      input data_ready_valid,
      input data_ready_sq_pos,
      input addr_ready_valid,
      input addr_ready_sq_pos,
      input sq_head,
      output expose_valid,
      output expose_rob_id,
      output marked_valid,
      output marked_rob_id
  );

  modport mdp(
      input data_ready_valid,
      input data_ready_sq_pos,
      input addr_ready_valid,
      input addr_ready_sq_pos,
      input sq_head
  );
endinterface

// Dependence predictor: training from the SQ and predictions for the LQ
interface flg_mdp_if #(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48
);
  import flg_pkg::*;
  localparam int LqIndexWidth = $clog2(LQ_ENTRIES);
  localparam int SqIndexWidth = $clog2(SQ_ENTRIES);
  localparam int SqPosWidth = SqIndexWidth + 1;

  // Store-address check found a violation (fourth cycle)
  logic                                        train_valid;
  logic [  LqIndexWidth-1:0]                   train_lq_index;
  logic [  SqIndexWidth-1:0]                   train_sq_index;

  // Loads tied to an older store, two cycles after their dispatch
  logic [DISPATCH_WIDTH-1:0]                   predict_valid;
  logic [DISPATCH_WIDTH-1:0][LqIndexWidth-1:0] predict_lq_index;
  logic [DISPATCH_WIDTH-1:0][  SqPosWidth-1:0] predict_sq_pos;
  logic                                        enable;

  // The same ties a cycle earlier, unregistered, for loads issued in the cycle after dispatch
  logic [DISPATCH_WIDTH-1:0]                   tie_valid;
  logic [DISPATCH_WIDTH-1:0][LqIndexWidth-1:0] tie_lq_index;

  modport mdp(
      input train_valid,
      input train_lq_index,
      input train_sq_index,
      output predict_valid,
      output predict_lq_index,
      output predict_sq_pos,
      output enable,
      output tie_valid,
      output tie_lq_index
  );

  modport sq(output train_valid, output train_lq_index, output train_sq_index);

  modport lq(
      input predict_valid,
      input predict_lq_index,
      input predict_sq_pos,
      input enable,
      input tie_valid,
      input tie_lq_index
  );
endinterface

// Store buffer to miss handling: ownership requests and losses
interface flg_sb_coh_if;
  import flg_pkg::*;

  // GetM through a free MSHR for a line in S or absent
  logic                       getm_valid;
  logic [LINE_ADDR_WIDTH-1:0] getm_line;
  logic [      SET_WIDTH-1:0] getm_set;
  logic                       getm_oldest;
  logic                       getm_ready;

  // Line now held in M at this set and way
  logic                       grant_valid;
  logic [LINE_ADDR_WIDTH-1:0] grant_line;
  logic [      SET_WIDTH-1:0] grant_set;
  logic [      WAY_WIDTH-1:0] grant_way;
  logic                       grant_error;

  // Line lost to a snoop or an eviction
  logic                       lost_valid;
  logic                       lost_snoop;
  logic [LINE_ADDR_WIDTH-1:0] lost_line;

  // Writeback acknowledged with an error
  logic                       put_error;

  // Oldest entry for a granted line has drained, so its acknowledgement can go
  logic                       used_valid;
  logic [LINE_ADDR_WIDTH-1:0] used_line;

  // Buffer state for fences and snoop matching
  logic                       sb_empty;

  // Snoop retrying a locked line, for the atomics
  logic                       snoop_waiting;
  logic [LINE_ADDR_WIDTH-1:0] snoop_line;

  modport sb(
      output getm_valid,
      output getm_line,
      output getm_set,
      output getm_oldest,
      input getm_ready,
      input grant_valid,
      input grant_line,
      input grant_set,
      input grant_way,
      input grant_error,
      input lost_valid,
      input lost_snoop,
      input lost_line,
      input put_error,
      output used_valid,
      output used_line,
      output sb_empty,
      input snoop_waiting,
      input snoop_line
  );

  modport mshr(
      input getm_valid,
      input getm_line,
      input getm_set,
      input getm_oldest,
      output getm_ready,
      output grant_valid,
      output grant_line,
      output grant_set,
      output grant_way,
      output grant_error,
      output lost_valid,
      output lost_snoop,
      output lost_line,
      output put_error,
      input used_valid,
      input used_line,
      input sb_empty,
      output snoop_waiting,
      output snoop_line
  );
endinterface

// SFENCE.VMA from the store queue to the DTLB
interface flg_sfence_if;
  import flg_pkg::*;

  logic                  req_valid;
  logic                  req_has_vaddr;
  logic [ VPN_WIDTH-1:0] req_vpn;
  logic                  req_has_asid;
  logic [ASID_WIDTH-1:0] req_asid;
  logic                  req_ready;
  logic                  done;

  modport sq(
      output req_valid,
      output req_has_vaddr,
      output req_vpn,
      output req_has_asid,
      output req_asid,
      input req_ready,
      input done
  );

  modport dtlb(
      input req_valid,
      input req_has_vaddr,
      input req_vpn,
      input req_has_asid,
      input req_asid,
      output req_ready,
      output done
  );
endinterface

// PMP rules from the CSR block to the pipes' checks, as registered bounds
interface flg_pmp_if;
  import flg_pkg::*;

  localparam int UnitWidth = PA_WIDTH - 2;

  logic                                  machine_mode;
  logic [PMP_ENTRIES-1:0]                rule_on;
  logic [PMP_ENTRIES-1:0][UnitWidth-1:0] rule_low;
  logic [PMP_ENTRIES-1:0][  UnitWidth:0] rule_high;
  logic [PMP_ENTRIES-1:0]                rule_read;
  logic [PMP_ENTRIES-1:0]                rule_write;
  logic [PMP_ENTRIES-1:0]                rule_locked;

  modport csr(
      output machine_mode,
      output rule_on,
      output rule_low,
      output rule_high,
      output rule_read,
      output rule_write,
      output rule_locked
  );

  modport check(
      input machine_mode,
      input rule_on,
      input rule_low,
      input rule_high,
      input rule_read,
      input rule_write,
      input rule_locked
  );
endinterface
// Uncached loads: the load queue offers its head, the load pipes take the held data
interface flg_uncached_load_if #(
    parameter int LQ_ENTRIES = 72
);
  import flg_pkg::*;
  localparam int LqIndexWidth = $clog2(LQ_ENTRIES);

  // Registered offer of the ROB-oldest load waiting for an uncached read
  logic                      offer_valid;
  logic [    LqIndexWidth:0] offer_pos;
  logic [      PA_WIDTH-1:0] offer_pa;
  logic [BYTES_PER_WORD-1:0] offer_byte_mask;

  // Answer of the read, one cycle
  logic                      done_valid;
  logic [  LqIndexWidth-1:0] done_lq_index;
  logic                      done_error;

  // Word held until the load writes back
  logic                      data_valid;
  logic [  LqIndexWidth-1:0] data_lq_index;
  logic [    WORD_WIDTH-1:0] data_word;

  modport lq(
      output offer_valid,
      output offer_pos,
      output offer_pa,
      output offer_byte_mask,
      input done_valid,
      input done_lq_index,
      input done_error
  );

  modport pipe(input data_valid, input data_lq_index, input data_word);

  modport unit(
      input offer_valid,
      input offer_pos,
      input offer_pa,
      input offer_byte_mask,
      output done_valid,
      output done_lq_index,
      output done_error,
      output data_valid,
      output data_lq_index,
      output data_word
  );
endinterface

// Uncached stores: the store buffer offers its oldest uncached entry
interface flg_uncached_store_if #(
    parameter int SB_ENTRIES = 16
);
  import flg_pkg::*;
  localparam int SbIndexWidth = $clog2(SB_ENTRIES);

  // Registered offer, held until a registered accept one cycle after the unit takes it
  logic                      offer_valid;
  logic [  SbIndexWidth-1:0] offer_index;
  logic [      PA_WIDTH-1:0] offer_pa;
  logic [BYTES_PER_WORD-1:0] offer_byte_mask;
  logic [    WORD_WIDTH-1:0] offer_data;
  logic                      accept;

  // Acknowledgement, one cycle, after which the entry leaves the buffer
  logic                      done_valid;
  logic [  SbIndexWidth-1:0] done_index;

  // No committed store is left in the SQ or the store buffer
  logic                      quiet;

  modport sb(
      output offer_valid,
      output offer_index,
      output offer_pa,
      output offer_byte_mask,
      output offer_data,
      input accept,
      input done_valid,
      input done_index,
      output quiet
  );

  modport unit(
      input offer_valid,
      input offer_index,
      input offer_pa,
      input offer_byte_mask,
      input offer_data,
      output accept,
      output done_valid,
      output done_index,
      input quiet
  );
endinterface

// Uncached requests to the coherence request arbiter
interface flg_uncached_req_if;
  import flg_pkg::*;

  logic                  valid;
  logic                  ready;
  logic                  write;
  logic [  PA_WIDTH-1:0] addr;
  logic [BEAT_WIDTH-1:0] data;
  logic [BEAT_BYTES-1:0] mask;

  modport unit(output valid, input ready, output write, output addr, output data, output mask);

  modport arb(input valid, output ready, input write, input addr, input data, input mask);
endinterface

// Atomic at the LQ head, its SQ entry and its address pass
interface flg_atomic_if #(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48
);
  import flg_pkg::*;
  localparam int LqIndexWidth = $clog2(LQ_ENTRIES);
  localparam int SqIndexWidth = $clog2(SQ_ENTRIES);

  // LQ head entry holding an LR, SC or AMO whose address is known
  logic                       head_valid;
  logic [     LqIndexWidth:0] head_pos;
  logic [     KIND_WIDTH-1:0] head_kind;
  logic [   ROB_ID_WIDTH-1:0] head_rob_id;
  logic [     DEST_WIDTH-1:0] head_dest;
  logic [     SIZE_WIDTH-1:0] head_size;
  logic [   AMO_OP_WIDTH-1:0] head_amo_op;
  logic                       head_aq;
  logic                       head_fault;
  logic [    CAUSE_WIDTH-1:0] head_cause;
  logic [       VA_WIDTH-1:0] head_va;
  logic [       PA_WIDTH-1:0] head_pa;
  logic [   SqIndexWidth-1:0] head_sq_index;

  // The head atomic has written back, and whether it exposes younger marked loads
  logic                       done_valid;
  logic [   LqIndexWidth-1:0] done_index;
  logic                       exposer_done;

  // SQ entry of an SC or AMO, and whether every older store has reached the L1
  logic                       sq_data_valid;
  logic [     WORD_WIDTH-1:0] sq_data;
  logic                       sq_drained;

  // Address pass of an SC or AMO, written into its LQ entry
  logic                       resolved_valid;
  logic [   LqIndexWidth-1:0] resolved_lq_index;
  logic [       VA_WIDTH-1:0] resolved_va;
  logic [WORD_ADDR_WIDTH-1:0] resolved_word;
  logic                       resolved_fault;
  logic [    CAUSE_WIDTH-1:0] resolved_cause;

  modport lq(
      output head_valid,
      output head_pos,
      output head_kind,
      output head_rob_id,
      output head_dest,
      output head_size,
      output head_amo_op,
      output head_aq,
      output head_fault,
      output head_cause,
      output head_va,
      output head_pa,
      output head_sq_index,
      input done_valid,
      input done_index,
      input resolved_valid,
      input resolved_lq_index,
      input resolved_va,
      input resolved_word,
      input resolved_fault,
      input resolved_cause
  );

  modport sq(
      input head_sq_index,
      input exposer_done,
      output sq_data_valid,
      output sq_data,
      output sq_drained,
      output resolved_valid,
      output resolved_lq_index,
      output resolved_va,
      output resolved_word,
      output resolved_fault,
      output resolved_cause
  );

  modport amo(
      input head_valid,
      input head_pos,
      input head_kind,
      input head_rob_id,
      input head_dest,
      input head_size,
      input head_amo_op,
      input head_aq,
      input head_fault,
      input head_cause,
      input head_va,
      input head_pa,
      output done_valid,
      output done_index,
      output exposer_done,
      input sq_data_valid,
      input sq_data,
      input sq_drained
  );
endinterface

// Line held by an atomic or a lock-out window: snoops retry and victim choice skips it
interface flg_amo_lock_if;
  import flg_pkg::*;

  logic                 valid;
  logic [SET_WIDTH-1:0] set;
  logic [WAY_WIDTH-1:0] way;

  modport amo(output valid, output set, output way);

  modport dcache(input valid, input set, input way);
endinterface

// Atomic result into the writeback register of load pipe 0
interface flg_atomic_wb_if #(
    parameter int LQ_ENTRIES = 72
);
  import flg_pkg::*;
  localparam int LqIndexWidth = $clog2(LQ_ENTRIES);

  logic                    valid;
  logic                    ready;
  logic [  LqIndexWidth:0] pos;
  logic [ROB_ID_WIDTH-1:0] rob_id;
  logic [  DEST_WIDTH-1:0] dest;
  logic [        XLEN-1:0] data;
  logic                    exception;
  logic [ CAUSE_WIDTH-1:0] cause;
  logic [        XLEN-1:0] tval;

  modport amo(
      output valid,
      input ready,
      output pos,
      output rob_id,
      output dest,
      output data,
      output exception,
      output cause,
      output tval
  );

  modport pipe(
      input valid,
      output ready,
      input pos,
      input rob_id,
      input dest,
      input data,
      input exception,
      input cause,
      input tval
  );
endinterface
