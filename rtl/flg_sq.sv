// Store queue

module flg_sq
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48,
    parameter int SB_ENTRIES = 16,
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_BASE = PMA_BASE_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_LIMIT = PMA_LIMIT_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PMA_CLASS_WIDTH-1:0] PMA_CLASS = PMA_CLASS_DEFAULT,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqCountWidth = $clog2(SQ_ENTRIES + 1),
    localparam int SqPosWidth = SqIndexWidth + 1,
    localparam int LqPosWidth = LqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    // Dispatch
    output logic                                           dispatch_ready,
    input  logic [DISPATCH_WIDTH-1:0]                      dispatch_valid,
    input  logic [DISPATCH_WIDTH-1:0][     KIND_WIDTH-1:0] dispatch_kind,
    input  logic [DISPATCH_WIDTH-1:0][   ROB_ID_WIDTH-1:0] dispatch_rob_id,
    input  logic [DISPATCH_WIDTH-1:0][     SIZE_WIDTH-1:0] dispatch_size,
    input  logic [DISPATCH_WIDTH-1:0]                      dispatch_aq,
    input  logic [DISPATCH_WIDTH-1:0]                      dispatch_rl,
    input  logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_pred,
    input  logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_succ,
    input  logic [DISPATCH_WIDTH-1:0]                      dispatch_fence_tso,
    output logic [    SqPosWidth-1:0]                      sq_tail,
    output logic [  SqCountWidth-1:0]                      sq_free_count,
    input  logic [    LqPosWidth-1:0]                      lq_tail,

    // Store-address issue
    input  logic                        sta_issue_valid,
    output logic                        sta_issue_ready,
    input  logic [    SqIndexWidth-1:0] sta_issue_sq_index,
    input  logic [            XLEN-1:0] sta_issue_base,
    input  logic [OFFSET_IMM_WIDTH-1:0] sta_issue_offset,

    // Store-data issue
    input  logic                    std_issue_valid,
    output logic                    std_issue_ready,
    input  logic [SqIndexWidth-1:0] std_issue_sq_index,
    input  logic [        XLEN-1:0] std_issue_data,

    // Completion
    output logic                    st_done_valid,
    output logic [SqIndexWidth-1:0] st_done_sq_index,
    output logic [ROB_ID_WIDTH-1:0] st_done_rob_id,
    output logic                    st_done_exception,
    output logic [ CAUSE_WIDTH-1:0] st_done_cause,
    output logic [        XLEN-1:0] st_done_tval,

    // Commit, flush and flush request
    input  logic [COMMIT_COUNT_WIDTH-1:0] commit_sq_count,
    input  logic [      ROB_ID_WIDTH-1:0] oldest_rob_id,
    input  logic                          flush_valid,
    input  logic [        SqPosWidth-1:0] flush_sq_tail,
    output logic                          flush_req_valid,
    output logic [      ROB_ID_WIDTH-1:0] flush_req_rob_id,
    output logic                          flush_req_younger_only,
    output logic                          nonspec_busy,

    input logic [XLATE_WIDTH-1:0] xlate_mode,

    flg_tlb_lookup_if.requester tlb,
    flg_pmp_if.check            pmp,
    flg_order_if.sq             order,
    flg_stlf_if.stlf            stlf0,
    flg_stlf_if.stlf            stlf1,
    flg_dc_store_if.store       dc,
    flg_sb_coh_if.sb            coh,
    flg_sfence_if.sq            sfence,
    flg_atomic_if.sq            atomic,
    flg_mdp_if.sq               mdp,
    flg_uncached_store_if.sb    uncached,

    output logic [1:0] evt_store_error,
    output logic evt_sb_full_search,
    output logic evt_split
);

  localparam int LineBits = LINE_BYTES * 8;

  // Allocation and pointers
  logic [DISPATCH_WIDTH-1:0][    SqPosWidth-1:0] slot_pos;
  logic [DISPATCH_WIDTH-1:0][    LqPosWidth-1:0] slot_lq_tail;
  logic [    SQ_ENTRIES-1:0][DISPATCH_WIDTH-1:0] alloc_slot;
  logic [    SqPosWidth-1:0]                     head;
  logic [    SqPosWidth-1:0]                     tail;
  logic [    SqPosWidth-1:0]                     commit_pos;
  logic                                          sq_drained;
  logic                                          depart;

  flg_sq_alloc #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_alloc (
      .clk            (clk),
      .rst            (rst),
      .dispatch_ready (dispatch_ready),
      .dispatch_valid (dispatch_valid),
      .dispatch_kind  (dispatch_kind),
      .sq_tail        (sq_tail),
      .sq_free_count  (sq_free_count),
      .lq_tail        (lq_tail),
      .std_issue_ready(std_issue_ready),
      .slot_pos       (slot_pos),
      .slot_lq_tail   (slot_lq_tail),
      .alloc_slot     (alloc_slot),
      .commit_sq_count(commit_sq_count),
      .flush_valid    (flush_valid),
      .flush_sq_tail  (flush_sq_tail),
      .depart         (depart),
      .head           (head),
      .tail           (tail),
      .commit_pos     (commit_pos),
      .sq_drained     (sq_drained)
  );

  // Store-address pipe
  logic                       sta_block;
  logic                       resolve_valid;
  logic                       resolve_shown;
  logic [     SqPosWidth-1:0] resolve_pos;
  logic                       resolve_sfence;
  logic                       resolve_fault;
  logic [WORD_ADDR_WIDTH-1:0] resolve_word;
  logic [ BYTES_PER_WORD-1:0] resolve_byte_mask;
  logic                       ahead_valid;
  logic [     SqPosWidth-1:0] ahead_pos;
  logic [PAGE_WORD_WIDTH-1:0] ahead_page_word;
  logic [ BYTES_PER_WORD-1:0] ahead_byte_mask;
  logic [                2:0] resolve_offset;
  logic                       resolve_va_bit;
  logic                       resolve_split;
  logic                       resolve_second;
  logic                       sta_first_part_valid;
  logic                       resolve_uncached;
  logic                       sta_done_valid;
  logic [   SqIndexWidth-1:0] sta_done_index;
  logic                       sta_done_exception;
  logic [    CAUSE_WIDTH-1:0] sta_done_cause;
  logic [       VA_WIDTH-1:0] sta_done_tval;
  logic                       sta_busy;
  logic                       issue_wrap;
  logic [     SIZE_WIDTH-1:0] issue_size;
  logic                       issue_sfence;
  logic                       issue_reads;
  logic                       issue_atomic;

  flg_sta_pipe #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .PMA_BASE  (PMA_BASE),
      .PMA_LIMIT (PMA_LIMIT),
      .PMA_CLASS (PMA_CLASS)
  ) u_sta_pipe (
      .clk               (clk),
      .rst               (rst),
      .issue_valid       (sta_issue_valid),
      .issue_ready       (sta_issue_ready),
      .issue_sq_index    (sta_issue_sq_index),
      .issue_base        (sta_issue_base),
      .issue_offset      (sta_issue_offset),
      .issue_block       (sta_block),
      .issue_entry_wrap  (issue_wrap),
      .issue_entry_size  (issue_size),
      .issue_entry_sfence(issue_sfence),
      .issue_entry_reads (issue_reads),
      .issue_entry_atomic(issue_atomic),
      .xlate_mode        (xlate_mode),
      .flush_valid       (flush_valid),
      .flush_sq_tail     (flush_sq_tail),
      .tlb               (tlb),
      .pmp               (pmp),
      .resolve_valid     (resolve_valid),
      .resolve_shown     (resolve_shown),
      .resolve_pos       (resolve_pos),
      .resolve_sfence    (resolve_sfence),
      .resolve_fault     (resolve_fault),
      .resolve_word      (resolve_word),
      .resolve_byte_mask (resolve_byte_mask),
      .resolve_offset    (resolve_offset),
      .resolve_va_bit    (resolve_va_bit),
      .resolve_split     (resolve_split),
      .resolve_second    (resolve_second),
      .first_part_valid  (sta_first_part_valid),
      .resolve_uncached  (resolve_uncached),
      .ahead_valid       (ahead_valid),
      .ahead_pos         (ahead_pos),
      .ahead_page_word   (ahead_page_word),
      .ahead_byte_mask   (ahead_byte_mask),
      .done_valid        (sta_done_valid),
      .done_sq_index     (sta_done_index),
      .done_exception    (sta_done_exception),
      .done_cause        (sta_done_cause),
      .done_tval         (sta_done_tval),
      .busy              (sta_busy),
      .evt_split         (evt_split)
  );

  // Entry flags and their read ports
  logic                    std_fire;
  logic [  KIND_WIDTH-1:0] std_kind;
  logic                    std_wrap;
  logic                    std_addr_valid;
  logic                    std_fault;
  logic                    std_entry_split;
  logic [  KIND_WIDTH-1:0] resolve_kind;
  logic                    resolve_data_valid;
  logic                    head_entry_valid;
  logic [  KIND_WIDTH-1:0] head_kind;
  logic [ROB_ID_WIDTH-1:0] head_rob_id;
  logic                    head_done;
  logic                    head_addr_valid;
  logic                    head_data_valid;
  logic                    head_split;
  logic                    head_uncached;
  logic [  KIND_WIDTH-1:0] done_kind;
  logic [LqIndexWidth-1:0] done_lq_index;
  logic [ROB_ID_WIDTH-1:0] done_rob_id;
  logic [  SQ_ENTRIES-1:0] entry_valid;
  logic [  SQ_ENTRIES-1:0] entry_wrap;
  logic [  SQ_ENTRIES-1:0] entry_data_valid;
  logic [  SQ_ENTRIES-1:0] fwd_addr_valid;
  logic [  SQ_ENTRIES-1:0] fwd_addr2_valid;
  logic [  SQ_ENTRIES-1:0] fwd_data_ready;
  logic                    sta_done_live;
  logic                    fence_complete;
  logic                    fwd_resolve_valid;
  logic                    fwd_resolve_forwards;

  flg_sq_entries #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_entries (
      .clk                 (clk),
      .rst                 (rst),
      .dispatch_kind       (dispatch_kind),
      .dispatch_rob_id     (dispatch_rob_id),
      .dispatch_size       (dispatch_size),
      .dispatch_aq         (dispatch_aq),
      .dispatch_rl         (dispatch_rl),
      .slot_pos            (slot_pos),
      .slot_lq_tail        (slot_lq_tail),
      .alloc_slot          (alloc_slot),
      .flush_valid         (flush_valid),
      .flush_sq_tail       (flush_sq_tail),
      .head_index          (head[SqIndexWidth-1:0]),
      .depart              (depart),
      .fence_complete      (fence_complete),
      .resolve_valid       (resolve_valid),
      .resolve_shown       (resolve_shown),
      .resolve_sfence      (resolve_sfence),
      .resolve_index       (resolve_pos[SqIndexWidth-1:0]),
      .resolve_second      (resolve_second),
      .resolve_split       (resolve_split),
      .resolve_fault       (resolve_fault),
      .resolve_uncached    (resolve_uncached),
      .std_issue_valid     (std_issue_valid),
      .std_issue_ready     (std_issue_ready),
      .std_issue_sq_index  (std_issue_sq_index),
      .std_fire            (std_fire),
      .sta_done_live       (sta_done_live),
      .sta_done_index      (sta_done_index),
      .sta_issue_sq_index  (sta_issue_sq_index),
      .issue_wrap          (issue_wrap),
      .issue_size          (issue_size),
      .issue_sfence        (issue_sfence),
      .issue_reads         (issue_reads),
      .issue_atomic        (issue_atomic),
      .std_kind            (std_kind),
      .std_wrap            (std_wrap),
      .std_addr_valid      (std_addr_valid),
      .std_fault           (std_fault),
      .std_split           (std_entry_split),
      .resolve_kind        (resolve_kind),
      .resolve_data_valid  (resolve_data_valid),
      .head_entry_valid    (head_entry_valid),
      .head_kind           (head_kind),
      .head_rob_id         (head_rob_id),
      .head_done           (head_done),
      .head_addr_valid     (head_addr_valid),
      .head_data_valid     (head_data_valid),
      .head_split          (head_split),
      .head_uncached       (head_uncached),
      .done_kind           (done_kind),
      .done_lq_index       (done_lq_index),
      .done_rob_id         (done_rob_id),
      .entry_valid         (entry_valid),
      .entry_wrap          (entry_wrap),
      .entry_data_valid    (entry_data_valid),
      .fwd_addr_valid      (fwd_addr_valid),
      .fwd_addr2_valid     (fwd_addr2_valid),
      .fwd_data_ready      (fwd_data_ready),
      .fwd_resolve_valid   (fwd_resolve_valid),
      .fwd_resolve_forwards(fwd_resolve_forwards)
  );

  // Entry addresses
  logic [WORD_ADDR_WIDTH-1:0]                      head_word;
  logic [ BYTES_PER_WORD-1:0]                      head_byte_mask;
  logic                                            head_va_bit;
  logic [WORD_ADDR_WIDTH-1:0]                      head_word2;
  logic [ BYTES_PER_WORD-1:0]                      head_byte_mask2;
  logic                                            head_va_bit2;
  logic [WORD_ADDR_WIDTH-1:0]                      done_word;
  logic [                2:0]                      std_entry_offset;
  logic [     SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word;
  logic [     SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_byte_mask;
  logic [     SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word2;
  logic [     SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_byte_mask2;

  flg_sq_address #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_address (
      .clk              (clk),
      .resolve_valid    (resolve_valid),
      .resolve_index    (resolve_pos[SqIndexWidth-1:0]),
      .resolve_second   (resolve_second),
      .resolve_word     (resolve_word),
      .resolve_byte_mask(resolve_byte_mask),
      .resolve_offset   (resolve_offset),
      .resolve_va_bit   (resolve_va_bit),
      .head_index       (head[SqIndexWidth-1:0]),
      .head_word        (head_word),
      .head_byte_mask   (head_byte_mask),
      .head_va_bit      (head_va_bit),
      .head_word2       (head_word2),
      .head_byte_mask2  (head_byte_mask2),
      .head_va_bit2     (head_va_bit2),
      .sta_done_index   (sta_done_index),
      .done_word        (done_word),
      .std_index        (std_issue_sq_index),
      .std_offset       (std_entry_offset),
      .entry_word       (entry_word),
      .entry_byte_mask  (entry_byte_mask),
      .entry_word2      (entry_word2),
      .entry_byte_mask2 (entry_byte_mask2)
  );

  // Entry data
  logic [  WORD_WIDTH-1:0]                 head_data;
  logic [SqIndexWidth-1:0]                 atomic_index;
  logic                                    atomic_data_valid;
  logic [  WORD_WIDTH-1:0]                 atomic_data;
  logic [  SQ_ENTRIES-1:0][WORD_WIDTH-1:0] entry_data;

  flg_sq_data #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_data (
      .clk               (clk),
      .std_fire          (std_fire),
      .std_issue_sq_index(std_issue_sq_index),
      .std_issue_data    (std_issue_data),
      .std_kind          (std_kind),
      .std_addr_valid    (std_addr_valid),
      .std_fault         (std_fault),
      .std_entry_split   (std_entry_split),
      .std_entry_offset  (std_entry_offset),
      .resolve_valid     (resolve_valid),
      .resolve_index     (resolve_pos[SqIndexWidth-1:0]),
      .resolve_second    (resolve_second),
      .resolve_sfence    (resolve_sfence),
      .resolve_fault     (resolve_fault),
      .resolve_split     (resolve_split),
      .resolve_offset    (resolve_offset),
      .entry_data_valid  (entry_data_valid),
      .head_index        (head[SqIndexWidth-1:0]),
      .head_data         (head_data),
      .atomic_index      (atomic_index),
      .atomic_data_valid (atomic_data_valid),
      .atomic_data       (atomic_data),
      .entry_data        (entry_data)
  );

  // Fences, the store buffer push, completions and flush requests
  logic                       sb_empty;
  logic                       sb_push_ready;
  logic                       push_valid;
  logic [WORD_ADDR_WIDTH-1:0] push_word;
  logic [ BYTES_PER_WORD-1:0] push_byte_mask;
  logic [     WORD_WIDTH-1:0] push_data;
  logic                       push_va_bit;
  logic                       push_uncached;
  logic                       epoch_start;

  flg_sq_head #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_head (
      .clk                   (clk),
      .rst                   (rst),
      .dispatch_fence_pred   (dispatch_fence_pred),
      .dispatch_fence_succ   (dispatch_fence_succ),
      .dispatch_fence_tso    (dispatch_fence_tso),
      .alloc_slot            (alloc_slot),
      .head                  (head),
      .tail                  (tail),
      .commit_pos            (commit_pos),
      .oldest_rob_id         (oldest_rob_id),
      .flush_valid           (flush_valid),
      .flush_sq_tail         (flush_sq_tail),
      .head_entry_valid      (head_entry_valid),
      .head_kind             (head_kind),
      .head_rob_id           (head_rob_id),
      .head_done             (head_done),
      .head_addr_valid       (head_addr_valid),
      .head_data_valid       (head_data_valid),
      .head_split            (head_split),
      .head_uncached         (head_uncached),
      .head_word             (head_word),
      .head_byte_mask        (head_byte_mask),
      .head_va_bit           (head_va_bit),
      .head_word2            (head_word2),
      .head_byte_mask2       (head_byte_mask2),
      .head_va_bit2          (head_va_bit2),
      .head_data             (head_data),
      .sta_busy              (sta_busy),
      .sta_block             (sta_block),
      .fence_complete        (fence_complete),
      .sb_empty              (sb_empty),
      .sb_push_ready         (sb_push_ready),
      .push_valid            (push_valid),
      .push_word             (push_word),
      .push_byte_mask        (push_byte_mask),
      .push_data             (push_data),
      .push_va_bit           (push_va_bit),
      .push_uncached         (push_uncached),
      .epoch_start           (epoch_start),
      .depart                (depart),
      .nonspec_busy          (nonspec_busy),
      .resolve_valid         (resolve_valid),
      .resolve_pos           (resolve_pos),
      .resolve_fault         (resolve_fault),
      .resolve_sfence        (resolve_sfence),
      .resolve_word          (resolve_word),
      .resolve_byte_mask     (resolve_byte_mask),
      .resolve_kind          (resolve_kind),
      .resolve_data_valid    (resolve_data_valid),
      .std_fire              (std_fire),
      .std_index             (std_issue_sq_index),
      .std_kind              (std_kind),
      .std_addr_valid        (std_addr_valid),
      .std_wrap              (std_wrap),
      .sta_done_valid        (sta_done_valid),
      .sta_done_index        (sta_done_index),
      .sta_done_exception    (sta_done_exception),
      .sta_done_cause        (sta_done_cause),
      .sta_done_tval         (sta_done_tval),
      .sta_first_part_valid  (sta_first_part_valid),
      .done_kind             (done_kind),
      .done_lq_index         (done_lq_index),
      .done_rob_id           (done_rob_id),
      .done_word             (done_word),
      .sta_done_live         (sta_done_live),
      .atomic_index          (atomic_index),
      .atomic_data_valid     (atomic_data_valid),
      .atomic_data           (atomic_data),
      .st_done_valid         (st_done_valid),
      .st_done_sq_index      (st_done_sq_index),
      .st_done_rob_id        (st_done_rob_id),
      .st_done_exception     (st_done_exception),
      .st_done_cause         (st_done_cause),
      .st_done_tval          (st_done_tval),
      .flush_req_valid       (flush_req_valid),
      .flush_req_rob_id      (flush_req_rob_id),
      .flush_req_younger_only(flush_req_younger_only),
      .sfence                (sfence),
      .order                 (order),
      .mdp                   (mdp),
      .atomic                (atomic)
  );

  // Store buffer
  logic [SB_ENTRIES-1:0]                      sb_fwd_valid;
  logic [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] sb_fwd_line;
  logic [SB_ENTRIES-1:0][     LINE_BYTES-1:0] sb_fwd_byte_mask;
  logic [SB_ENTRIES-1:0][       LineBits-1:0] sb_fwd_data;
  logic [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] sb_fwd_older;

  flg_sb #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_sb (
      .clk            (clk),
      .rst            (rst),
      .push_valid     (push_valid),
      .push_ready     (sb_push_ready),
      .push_word      (push_word),
      .push_byte_mask (push_byte_mask),
      .push_data      (push_data),
      .push_va_bit    (push_va_bit),
      .push_uncached  (push_uncached),
      .epoch_start    (epoch_start),
      .empty          (sb_empty),
      .fwd_valid      (sb_fwd_valid),
      .fwd_line       (sb_fwd_line),
      .fwd_byte_mask  (sb_fwd_byte_mask),
      .fwd_data       (sb_fwd_data),
      .fwd_older      (sb_fwd_older),
      .dc             (dc),
      .coh            (coh),
      .uncached       (uncached),
      .sq_drained     (sq_drained),
      .evt_store_error(evt_store_error),
      .evt_full_search(evt_sb_full_search)
  );

  // Forward to both load pipes
  flg_stlf #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES)
  ) u_stlf0 (
      .clk              (clk),
      .rst              (rst),
      .sq_valid         (entry_valid),
      .sq_wrap          (entry_wrap),
      .sq_addr_valid    (fwd_addr_valid),
      .sq_data_ready    (fwd_data_ready),
      .sq_word          (entry_word),
      .sq_byte_mask     (entry_byte_mask),
      .sq_data          (entry_data),
      .sq_head          (head),
      .sq_addr2_valid   (fwd_addr2_valid),
      .sq_word2         (entry_word2),
      .sq_byte_mask2    (entry_byte_mask2),
      .resolve_valid    (fwd_resolve_valid),
      .resolve_forwards (fwd_resolve_forwards),
      .resolve_second   (resolve_second),
      .resolve_word     (resolve_word),
      .resolve_byte_mask(resolve_byte_mask),
      .resolve_pos      (resolve_pos),
      .ahead_valid      (ahead_valid),
      .ahead_page_word  (ahead_page_word),
      .ahead_byte_mask  (ahead_byte_mask),
      .ahead_pos        (ahead_pos),
      .sb_valid         (sb_fwd_valid),
      .sb_line          (sb_fwd_line),
      .sb_byte_mask     (sb_fwd_byte_mask),
      .sb_data          (sb_fwd_data),
      .sb_older         (sb_fwd_older),
      .port             (stlf0)
  );

  flg_stlf #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES)
  ) u_stlf1 (
      .clk              (clk),
      .rst              (rst),
      .sq_valid         (entry_valid),
      .sq_wrap          (entry_wrap),
      .sq_addr_valid    (fwd_addr_valid),
      .sq_data_ready    (fwd_data_ready),
      .sq_word          (entry_word),
      .sq_byte_mask     (entry_byte_mask),
      .sq_data          (entry_data),
      .sq_head          (head),
      .sq_addr2_valid   (fwd_addr2_valid),
      .sq_word2         (entry_word2),
      .sq_byte_mask2    (entry_byte_mask2),
      .resolve_valid    (fwd_resolve_valid),
      .resolve_forwards (fwd_resolve_forwards),
      .resolve_second   (resolve_second),
      .resolve_word     (resolve_word),
      .resolve_byte_mask(resolve_byte_mask),
      .resolve_pos      (resolve_pos),
      .ahead_valid      (ahead_valid),
      .ahead_page_word  (ahead_page_word),
      .ahead_byte_mask  (ahead_byte_mask),
      .ahead_pos        (ahead_pos),
      .sb_valid         (sb_fwd_valid),
      .sb_line          (sb_fwd_line),
      .sb_byte_mask     (sb_fwd_byte_mask),
      .sb_data          (sb_fwd_data),
      .sb_older         (sb_fwd_older),
      .port             (stlf1)
  );

endmodule
