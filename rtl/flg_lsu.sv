// Flagler-LSU top

module flg_lsu
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48,
    parameter int MSHR_COUNT = 16,
    parameter int SB_ENTRIES = 16,
    parameter int L1_WAYS = 8,
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_BASE = PMA_BASE_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_LIMIT = PMA_LIMIT_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PMA_CLASS_WIDTH-1:0] PMA_CLASS = PMA_CLASS_DEFAULT,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int LqCountWidth = $clog2(LQ_ENTRIES + 1),
    localparam int SqCountWidth = $clog2(SQ_ENTRIES + 1),
    localparam int MshrCountWidth = $clog2(MAX_MSHRS + 1)
) (
    input logic clk,
    input logic rst,

    // Dispatch
    output logic                                           dispatch_ready,
    input  logic [DISPATCH_WIDTH-1:0]                      dispatch_valid,
    input  logic [DISPATCH_WIDTH-1:0][     KIND_WIDTH-1:0] dispatch_kind,
    input  logic [DISPATCH_WIDTH-1:0][   ROB_ID_WIDTH-1:0] dispatch_rob_id,
    input  logic [DISPATCH_WIDTH-1:0][     DEST_WIDTH-1:0] dispatch_dest,
    input  logic [DISPATCH_WIDTH-1:0][     SIZE_WIDTH-1:0] dispatch_size,
    input  logic [DISPATCH_WIDTH-1:0]                      dispatch_unsigned,
    input  logic [DISPATCH_WIDTH-1:0][   AMO_OP_WIDTH-1:0] dispatch_amo_op,
    input  logic [DISPATCH_WIDTH-1:0]                      dispatch_aq,
    input  logic [DISPATCH_WIDTH-1:0]                      dispatch_rl,
    input  logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_pred,
    input  logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_succ,
    input  logic [DISPATCH_WIDTH-1:0]                      dispatch_fence_tso,
    input  logic [DISPATCH_WIDTH-1:0][           XLEN-1:0] dispatch_pc,
    output logic [    LqIndexWidth:0]                      lq_tail,
    output logic [  LqCountWidth-1:0]                      lq_free_count,
    output logic [    SqIndexWidth:0]                      sq_tail,
    output logic [  SqCountWidth-1:0]                      sq_free_count,

    // Load issue
    input  logic [LOAD_PIPES-1:0]                       ld_issue_valid,
    output logic [LOAD_PIPES-1:0]                       ld_issue_ready,
    input  logic [LOAD_PIPES-1:0][    LqIndexWidth-1:0] ld_issue_lq_index,
    input  logic [LOAD_PIPES-1:0][            XLEN-1:0] ld_issue_base,
    input  logic [LOAD_PIPES-1:0][OFFSET_IMM_WIDTH-1:0] ld_issue_offset,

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

    // Load writeback
    output logic [LOAD_PIPES-1:0]                   wb_valid,
    output logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] wb_lq_index,
    output logic [LOAD_PIPES-1:0][ROB_ID_WIDTH-1:0] wb_rob_id,
    output logic [LOAD_PIPES-1:0][  DEST_WIDTH-1:0] wb_dest,
    output logic [LOAD_PIPES-1:0][        XLEN-1:0] wb_data,
    output logic [LOAD_PIPES-1:0]                   wb_exception,
    output logic [LOAD_PIPES-1:0][ CAUSE_WIDTH-1:0] wb_cause,
    output logic [LOAD_PIPES-1:0][        XLEN-1:0] wb_tval,

    // Store completion
    output logic                    st_done_valid,
    output logic [SqIndexWidth-1:0] st_done_sq_index,
    output logic [ROB_ID_WIDTH-1:0] st_done_rob_id,
    output logic                    st_done_exception,
    output logic [ CAUSE_WIDTH-1:0] st_done_cause,
    output logic [        XLEN-1:0] st_done_tval,

    // Speculative wakeup and cancel
    output logic [LOAD_PIPES-1:0]                 wakeup_valid,
    output logic [LOAD_PIPES-1:0][DEST_WIDTH-1:0] wakeup_dest,
    output logic [LOAD_PIPES-1:0]                 cancel_valid,
    output logic [LOAD_PIPES-1:0][DEST_WIDTH-1:0] cancel_dest,

    // Commit
    input logic [COMMIT_COUNT_WIDTH-1:0] commit_lq_count,
    input logic [COMMIT_COUNT_WIDTH-1:0] commit_sq_count,
    input logic [      ROB_ID_WIDTH-1:0] oldest_rob_id,

    // Flush in and flush request out
    input  logic                    flush_valid,
    input  logic [ROB_ID_WIDTH-1:0] flush_rob_id,
    input  logic [  LqIndexWidth:0] flush_lq_tail,
    input  logic [  SqIndexWidth:0] flush_sq_tail,
    output logic                    flush_req_valid,
    output logic [ROB_ID_WIDTH-1:0] flush_req_rob_id,
    output logic                    flush_req_younger_only,
    output logic                    nonspec_busy,

    // Translation state
    input logic [     PRIV_WIDTH-1:0] priv,
    input logic [SATP_MODE_WIDTH-1:0] satp_mode,
    input logic [     ASID_WIDTH-1:0] satp_asid,
    input logic                       status_sum,
    input logic                       status_mxr,
    input logic                       status_mprv,
    input logic [     PRIV_WIDTH-1:0] status_mpp,

    // CSR access
    input  logic                      csr_valid,
    input  logic                      csr_write,
    input  logic [CSR_ADDR_WIDTH-1:0] csr_addr,
    input  logic [          XLEN-1:0] csr_wdata,
    output logic                      csr_resp_valid,
    output logic [          XLEN-1:0] csr_resp_rdata,
    output logic                      csr_resp_error,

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
    input  logic                          sfence_done,

    // Coherence request channel
    output logic                        creq_valid,
    input  logic                        creq_ready,
    output logic [REQ_OPCODE_WIDTH-1:0] creq_opcode,
    output logic [    COH_ID_WIDTH-1:0] creq_id,
    output logic [        PA_WIDTH-1:0] creq_addr,
    output logic                        creq_beat,
    output logic [      BEAT_WIDTH-1:0] creq_data,
    output logic [      BEAT_BYTES-1:0] creq_mask,

    // Coherence response channel
    input  logic                         cresp_valid,
    output logic                         cresp_ready,
    input  logic [RESP_OPCODE_WIDTH-1:0] cresp_opcode,
    input  logic [     COH_ID_WIDTH-1:0] cresp_id,
    input  logic                         cresp_beat,
    input  logic [       BEAT_WIDTH-1:0] cresp_data,
    input  logic                         cresp_error,

    // Coherence snoop channel
    input  logic                          snp_valid,
    output logic                          snp_ready,
    input  logic [SNOOP_OPCODE_WIDTH-1:0] snp_opcode,
    input  logic [          PA_WIDTH-1:0] snp_addr,

    // Coherence snoop response channel
    output logic                          srsp_valid,
    input  logic                          srsp_ready,
    output logic [SRESP_OPCODE_WIDTH-1:0] srsp_opcode,
    output logic [      COH_ID_WIDTH-1:0] srsp_id,
    output logic [          PA_WIDTH-1:0] srsp_addr,
    output logic                          srsp_beat,
    output logic [        BEAT_WIDTH-1:0] srsp_data,

    // Events
    output logic [    LOAD_PIPES-1:0] evt_load_issue,
    output logic [    LOAD_PIPES-1:0] evt_load_complete,
    output logic [    LOAD_PIPES-1:0] evt_load_replay,
    output logic [    LOAD_PIPES-1:0] evt_bank_conflict,
    output logic [    LOAD_PIPES-1:0] evt_way_mispredict,
    output logic [    LOAD_PIPES-1:0] evt_dtlb_miss,
    output logic [    LOAD_PIPES-1:0] evt_l1_miss,
    output logic [               2:0] evt_data_way_reads,
    output logic [MshrCountWidth-1:0] evt_mshr_busy,
    output logic                      evt_snoop,
    output logic                      evt_lq_full_search,
    output logic [               1:0] evt_store_error,
    output logic                      evt_sb_full_search,
    output logic                      evt_lq_mark,
    output logic                      evt_atomic,
    output logic                      evt_sc_fail,
    output logic                      evt_snoop_wait,
    output logic                      evt_uncached,
    output logic [               1:0] evt_split,
    output logic [               1:0] evt_mdp_wait
);

  // Unit interfaces
  flg_tlb_lookup_if tlb_load0 ();
  flg_tlb_lookup_if tlb_load1 ();
  flg_tlb_lookup_if tlb_store ();
  flg_dc_load_if dc_load0 ();
  flg_dc_load_if dc_load1 ();
  flg_dc_fill_if dc_fill ();
  flg_dc_store_if dc_store ();
  flg_miss_if miss0 ();
  flg_miss_if miss1 ();
  flg_lq_pipe_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) lq_pipe0 ();
  flg_lq_pipe_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) lq_pipe1 ();
  flg_stlf_if #(.SQ_ENTRIES(SQ_ENTRIES)) stlf0 ();
  flg_stlf_if #(.SQ_ENTRIES(SQ_ENTRIES)) stlf1 ();
  flg_lq_wake_if lq_wake ();
  flg_handover_if #(.LQ_ENTRIES(LQ_ENTRIES)) handover ();
  flg_order_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) order ();
  flg_sb_coh_if sb_coh ();
  flg_sfence_if sfence ();
  flg_dc_store_if sb_dc ();
  flg_sb_coh_if sb_coh_local ();
  flg_atomic_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) atomic ();
  flg_atomic_wb_if #(.LQ_ENTRIES(LQ_ENTRIES)) atomic_wb0 ();
  flg_atomic_wb_if #(.LQ_ENTRIES(LQ_ENTRIES)) atomic_wb1 ();
  flg_amo_lock_if amo_lock ();
  flg_mdp_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) mdp ();
  flg_pmp_if pmp ();
  flg_uncached_load_if #(.LQ_ENTRIES(LQ_ENTRIES)) uncached_load ();
  flg_uncached_store_if #(.SB_ENTRIES(SB_ENTRIES)) uncached_store ();
  flg_uncached_req_if uncached_req ();

  logic [         XLATE_WIDTH-1:0] xlate_mode;
  logic                            lq_dispatch_ready;
  logic                            sq_dispatch_ready;
  logic                            lq_nonspec_busy;
  logic                            sq_nonspec_busy;
  logic                            amo_nonspec_busy;
  logic                            uncached_nonspec_busy;
  logic [                     1:0] sb_store_error;
  logic                            uncached_store_error;
  logic [  CTRL_LOCKOUT_WIDTH-1:0] ctrl_lockout_window;
  logic [CTRL_MDP_CLEAR_WIDTH-1:0] ctrl_mdp_clear_interval;
  logic                            ctrl_waypred_enable;
  logic                            ctrl_mdp_enable;
  logic                            ctrl_write;
  logic [          LOAD_PIPES-1:0] pipe_issue_ready;

  assign dispatch_ready = lq_dispatch_ready & sq_dispatch_ready;
  assign nonspec_busy = lq_nonspec_busy | sq_nonspec_busy | uncached_nonspec_busy | amo_nonspec_busy;
  assign ld_issue_ready = pipe_issue_ready;

  // Add the store buffer's and the uncached path's store errors
  always_ff @(posedge clk) begin
    if (rst) evt_store_error <= '0;
    else evt_store_error <= sb_store_error + 2'(uncached_store_error);
  end

  // Count the accesses split in each cycle
  logic [LOAD_PIPES:0] split_started;

  always_ff @(posedge clk) begin
    if (rst) evt_split <= '0;
    else evt_split <= 2'(split_started[0]) + 2'(split_started[1]) + 2'(split_started[2]);
  end

  // Load pipes and their predictor trainings
  logic [LOAD_PIPES-1:0]                   replay_train_valid;
  logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] replay_train_lq_index;
  logic [LOAD_PIPES-1:0][SqIndexWidth-1:0] replay_train_sq_index;

  flg_load_pipe #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .PIPE_INDEX(0),
      .PMA_BASE  (PMA_BASE),
      .PMA_LIMIT (PMA_LIMIT),
      .PMA_CLASS (PMA_CLASS)
  ) u_load_pipe0 (
      .clk               (clk),
      .rst               (rst),
      .issue_valid       (ld_issue_valid[0]),
      .issue_ready       (pipe_issue_ready[0]),
      .issue_lq_index    (ld_issue_lq_index[0]),
      .issue_base        (ld_issue_base[0]),
      .issue_offset      (ld_issue_offset[0]),
      .xlate_mode        (xlate_mode),
      .flush_valid       (flush_valid),
      .flush_lq_tail     (flush_lq_tail),
      .tlb               (tlb_load0),
      .dc                (dc_load0),
      .miss              (miss0),
      .lq                (lq_pipe0),
      .stlf              (stlf0),
      .atomic_wb         (atomic_wb0),
      .pmp               (pmp),
      .uncached          (uncached_load),
      .wb_valid          (wb_valid[0]),
      .wb_lq_index       (wb_lq_index[0]),
      .wb_rob_id         (wb_rob_id[0]),
      .wb_dest           (wb_dest[0]),
      .wb_data           (wb_data[0]),
      .wb_exception      (wb_exception[0]),
      .wb_cause          (wb_cause[0]),
      .wb_tval           (wb_tval[0]),
      .wakeup_valid      (wakeup_valid[0]),
      .wakeup_dest       (wakeup_dest[0]),
      .cancel_valid      (cancel_valid[0]),
      .cancel_dest       (cancel_dest[0]),
      .evt_issue         (evt_load_issue[0]),
      .evt_complete      (evt_load_complete[0]),
      .evt_replay        (evt_load_replay[0]),
      .evt_bank_conflict (evt_bank_conflict[0]),
      .evt_way_mispredict(evt_way_mispredict[0]),
      .evt_dtlb_miss     (evt_dtlb_miss[0]),
      .evt_l1_miss       (evt_l1_miss[0]),
      .evt_split         (split_started[0]),
      .train_valid       (replay_train_valid[0]),
      .train_lq_index    (replay_train_lq_index[0]),
      .train_sq_index    (replay_train_sq_index[0])
  );

  flg_load_pipe #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .PIPE_INDEX(1),
      .PMA_BASE  (PMA_BASE),
      .PMA_LIMIT (PMA_LIMIT),
      .PMA_CLASS (PMA_CLASS)
  ) u_load_pipe1 (
      .clk               (clk),
      .rst               (rst),
      .issue_valid       (ld_issue_valid[1]),
      .issue_ready       (pipe_issue_ready[1]),
      .issue_lq_index    (ld_issue_lq_index[1]),
      .issue_base        (ld_issue_base[1]),
      .issue_offset      (ld_issue_offset[1]),
      .xlate_mode        (xlate_mode),
      .flush_valid       (flush_valid),
      .flush_lq_tail     (flush_lq_tail),
      .tlb               (tlb_load1),
      .dc                (dc_load1),
      .miss              (miss1),
      .lq                (lq_pipe1),
      .stlf              (stlf1),
      .atomic_wb         (atomic_wb1),
      .pmp               (pmp),
      .uncached          (uncached_load),
      .wb_valid          (wb_valid[1]),
      .wb_lq_index       (wb_lq_index[1]),
      .wb_rob_id         (wb_rob_id[1]),
      .wb_dest           (wb_dest[1]),
      .wb_data           (wb_data[1]),
      .wb_exception      (wb_exception[1]),
      .wb_cause          (wb_cause[1]),
      .wb_tval           (wb_tval[1]),
      .wakeup_valid      (wakeup_valid[1]),
      .wakeup_dest       (wakeup_dest[1]),
      .cancel_valid      (cancel_valid[1]),
      .cancel_dest       (cancel_dest[1]),
      .evt_issue         (evt_load_issue[1]),
      .evt_complete      (evt_load_complete[1]),
      .evt_replay        (evt_load_replay[1]),
      .evt_bank_conflict (evt_bank_conflict[1]),
      .evt_way_mispredict(evt_way_mispredict[1]),
      .evt_dtlb_miss     (evt_dtlb_miss[1]),
      .evt_l1_miss       (evt_l1_miss[1]),
      .evt_split         (split_started[1]),
      .train_valid       (replay_train_valid[1]),
      .train_lq_index    (replay_train_lq_index[1]),
      .train_sq_index    (replay_train_sq_index[1])
  );

  // Atomic results use load pipe 0 only
  assign atomic_wb1.valid     = 1'b0;
  assign atomic_wb1.pos       = '0;
  assign atomic_wb1.rob_id    = '0;
  assign atomic_wb1.dest      = '0;
  assign atomic_wb1.data      = '0;
  assign atomic_wb1.exception = 1'b0;
  assign atomic_wb1.cause     = '0;
  assign atomic_wb1.tval      = '0;

  // Load queue and replay
  flg_lq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_lq (
      .clk               (clk),
      .rst               (rst),
      .dispatch_ready    (lq_dispatch_ready),
      .dispatch_valid    (dispatch_valid),
      .dispatch_kind     (dispatch_kind),
      .dispatch_rob_id   (dispatch_rob_id),
      .dispatch_dest     (dispatch_dest),
      .dispatch_size     (dispatch_size),
      .dispatch_unsigned (dispatch_unsigned),
      .dispatch_aq       (dispatch_aq),
      .dispatch_amo_op   (dispatch_amo_op),
      .lq_tail           (lq_tail),
      .lq_free_count     (lq_free_count),
      .sq_tail           (sq_tail),
      .commit_lq_count   (commit_lq_count),
      .oldest_rob_id     (oldest_rob_id),
      .flush_valid       (flush_valid),
      .flush_lq_tail     (flush_lq_tail),
      .pipe0             (lq_pipe0),
      .pipe1             (lq_pipe1),
      .wake              (lq_wake),
      .handover          (handover),
      .order             (order),
      .mdp               (mdp),
      .atomic            (atomic),
      .uncached          (uncached_load),
      .nonspec_busy      (lq_nonspec_busy),
      .evt_lq_full_search(evt_lq_full_search),
      .evt_lq_mark       (evt_lq_mark)
  );

  // Store queue, store buffer and forwarding
  flg_sq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES),
      .PMA_BASE  (PMA_BASE),
      .PMA_LIMIT (PMA_LIMIT),
      .PMA_CLASS (PMA_CLASS)
  ) u_sq (
      .clk                   (clk),
      .rst                   (rst),
      .dispatch_ready        (sq_dispatch_ready),
      .dispatch_valid        (dispatch_valid),
      .dispatch_kind         (dispatch_kind),
      .dispatch_rob_id       (dispatch_rob_id),
      .dispatch_size         (dispatch_size),
      .dispatch_aq           (dispatch_aq),
      .dispatch_rl           (dispatch_rl),
      .dispatch_fence_pred   (dispatch_fence_pred),
      .dispatch_fence_succ   (dispatch_fence_succ),
      .dispatch_fence_tso    (dispatch_fence_tso),
      .sq_tail               (sq_tail),
      .sq_free_count         (sq_free_count),
      .lq_tail               (lq_tail),
      .sta_issue_valid       (sta_issue_valid),
      .sta_issue_ready       (sta_issue_ready),
      .sta_issue_sq_index    (sta_issue_sq_index),
      .sta_issue_base        (sta_issue_base),
      .sta_issue_offset      (sta_issue_offset),
      .std_issue_valid       (std_issue_valid),
      .std_issue_ready       (std_issue_ready),
      .std_issue_sq_index    (std_issue_sq_index),
      .std_issue_data        (std_issue_data),
      .st_done_valid         (st_done_valid),
      .st_done_sq_index      (st_done_sq_index),
      .st_done_rob_id        (st_done_rob_id),
      .st_done_exception     (st_done_exception),
      .st_done_cause         (st_done_cause),
      .st_done_tval          (st_done_tval),
      .commit_sq_count       (commit_sq_count),
      .oldest_rob_id         (oldest_rob_id),
      .flush_valid           (flush_valid),
      .flush_sq_tail         (flush_sq_tail),
      .flush_req_valid       (flush_req_valid),
      .flush_req_rob_id      (flush_req_rob_id),
      .flush_req_younger_only(flush_req_younger_only),
      .nonspec_busy          (sq_nonspec_busy),
      .xlate_mode            (xlate_mode),
      .tlb                   (tlb_store),
      .pmp                   (pmp),
      .order                 (order),
      .stlf0                 (stlf0),
      .stlf1                 (stlf1),
      .dc                    (sb_dc),
      .coh                   (sb_coh_local),
      .sfence                (sfence),
      .atomic                (atomic),
      .mdp                   (mdp),
      .uncached              (uncached_store),
      .evt_store_error       (sb_store_error),
      .evt_sb_full_search    (evt_sb_full_search),
      .evt_split             (split_started[2])
  );

  // Atomics
  flg_amo #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .PMA_BASE  (PMA_BASE),
      .PMA_LIMIT (PMA_LIMIT),
      .PMA_CLASS (PMA_CLASS)
  ) u_amo (
      .clk           (clk),
      .rst           (rst),
      .oldest_rob_id (oldest_rob_id),
      .flush_valid   (flush_valid),
      .lockout_window(ctrl_lockout_window),
      .atomic        (atomic),
      .wb            (atomic_wb0),
      .sb_dc         (sb_dc),
      .sb_coh        (sb_coh_local),
      .dc            (dc_store),
      .coh           (sb_coh),
      .lock          (amo_lock),
      .nonspec_busy  (amo_nonspec_busy),
      .evt_atomic    (evt_atomic),
      .evt_sc_fail   (evt_sc_fail),
      .evt_snoop_wait(evt_snoop_wait)
  );

  // DTLB
  flg_dtlb u_dtlb (
      .clk                  (clk),
      .rst                  (rst),
      .priv                 (priv),
      .satp_mode            (satp_mode),
      .satp_asid            (satp_asid),
      .status_sum           (status_sum),
      .status_mxr           (status_mxr),
      .status_mprv          (status_mprv),
      .status_mpp           (status_mpp),
      .xlate_mode           (xlate_mode),
      .lookup0              (tlb_load0),
      .lookup1              (tlb_load1),
      .lookup2              (tlb_store),
      .wake                 (lq_wake),
      .sfence               (sfence),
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
      .sfence_req_valid     (sfence_req_valid),
      .sfence_req_ready     (sfence_req_ready),
      .sfence_req_has_vaddr (sfence_req_has_vaddr),
      .sfence_req_vpn       (sfence_req_vpn),
      .sfence_req_has_asid  (sfence_req_has_asid),
      .sfence_req_asid      (sfence_req_asid),
      .sfence_done          (sfence_done)
  );

  // Dependence predictor
  flg_mdp #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_mdp (
      .clk                  (clk),
      .rst                  (rst),
      .dispatch_valid       (dispatch_valid),
      .dispatch_kind        (dispatch_kind),
      .dispatch_pc          (dispatch_pc),
      .lq_tail              (lq_tail),
      .sq_tail              (sq_tail),
      .flush_valid          (flush_valid),
      .flush_lq_tail        (flush_lq_tail),
      .flush_sq_tail        (flush_sq_tail),
      .ctrl_write           (ctrl_write),
      .ctrl_clear_interval  (ctrl_mdp_clear_interval),
      .ctrl_enable          (ctrl_mdp_enable),
      .port                 (mdp),
      .order                (order),
      .replay_train_valid   (replay_train_valid),
      .replay_train_lq_index(replay_train_lq_index),
      .replay_train_sq_index(replay_train_sq_index),
      .evt_wait             (evt_mdp_wait)
  );

  // CSRs
  flg_lsu_csr u_csr (
      .clk                    (clk),
      .rst                    (rst),
      .csr_valid              (csr_valid),
      .csr_write              (csr_write),
      .csr_addr               (csr_addr),
      .csr_wdata              (csr_wdata),
      .csr_resp_valid         (csr_resp_valid),
      .csr_resp_rdata         (csr_resp_rdata),
      .csr_resp_error         (csr_resp_error),
      .ctrl_lockout_window    (ctrl_lockout_window),
      .ctrl_mdp_clear_interval(ctrl_mdp_clear_interval),
      .ctrl_waypred_enable    (ctrl_waypred_enable),
      .ctrl_mdp_enable        (ctrl_mdp_enable),
      .ctrl_write             (ctrl_write),
      .priv                   (priv),
      .status_mprv            (status_mprv),
      .status_mpp             (status_mpp),
      .pmp                    (pmp)
  );

  // L1 data cache arrays
  flg_dcache #(
      .L1_WAYS(L1_WAYS)
  ) u_dcache (
      .clk               (clk),
      .rst               (rst),
      .waypred_enable    (ctrl_waypred_enable),
      .load0             (dc_load0),
      .load1             (dc_load1),
      .fill              (dc_fill),
      .store             (dc_store),
      .amo_lock          (amo_lock),
      .evt_data_way_reads(evt_data_way_reads)
  );

  // Miss handling and coherence
  flg_mshr #(
      .MSHR_COUNT(MSHR_COUNT),
      .LQ_ENTRIES(LQ_ENTRIES),
      .L1_WAYS   (L1_WAYS)
  ) u_mshr (
      .clk          (clk),
      .rst          (rst),
      .miss0        (miss0),
      .miss1        (miss1),
      .wake         (lq_wake),
      .handover     (handover),
      .dc           (dc_fill),
      .sb           (sb_coh),
      .uncached     (uncached_req),
      .creq_valid   (creq_valid),
      .creq_ready   (creq_ready),
      .creq_opcode  (creq_opcode),
      .creq_id      (creq_id),
      .creq_addr    (creq_addr),
      .creq_beat    (creq_beat),
      .creq_data    (creq_data),
      .creq_mask    (creq_mask),
      .cresp_valid  (cresp_valid),
      .cresp_ready  (cresp_ready),
      .cresp_opcode (cresp_opcode),
      .cresp_id     (cresp_id),
      .cresp_beat   (cresp_beat),
      .cresp_data   (cresp_data),
      .cresp_error  (cresp_error),
      .snp_valid    (snp_valid),
      .snp_ready    (snp_ready),
      .snp_opcode   (snp_opcode),
      .snp_addr     (snp_addr),
      .srsp_valid   (srsp_valid),
      .srsp_ready   (srsp_ready),
      .srsp_opcode  (srsp_opcode),
      .srsp_id      (srsp_id),
      .srsp_addr    (srsp_addr),
      .srsp_beat    (srsp_beat),
      .srsp_data    (srsp_data),
      .evt_mshr_busy(evt_mshr_busy),
      .evt_snoop    (evt_snoop)
  );

  // Uncached and I/O accesses
  flg_uncached #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES)
  ) u_uncached (
      .clk            (clk),
      .rst            (rst),
      .load           (uncached_load),
      .store          (uncached_store),
      .req            (uncached_req),
      .cresp_valid    (cresp_valid),
      .cresp_ready    (cresp_ready),
      .cresp_id       (cresp_id),
      .cresp_data     (cresp_data),
      .cresp_error    (cresp_error),
      .cresp_opcode   (cresp_opcode),
      .wb_valid       (wb_valid),
      .wb_lq_index    (wb_lq_index),
      .flush_valid    (flush_valid),
      .flush_lq_tail  (flush_lq_tail),
      .nonspec_busy   (uncached_nonspec_busy),
      .evt_uncached   (evt_uncached),
      .evt_store_error(uncached_store_error)
  );

endmodule
