// Store queue entries

module flg_sq_entries
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SQ_ENTRIES   = 48,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1,
    localparam int LqPosWidth   = LqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    // Allocation
    input logic [DISPATCH_WIDTH-1:0][  KIND_WIDTH-1:0] dispatch_kind,
    input logic [DISPATCH_WIDTH-1:0][ROB_ID_WIDTH-1:0] dispatch_rob_id,
    input logic [DISPATCH_WIDTH-1:0][  SIZE_WIDTH-1:0] dispatch_size,
    input logic [DISPATCH_WIDTH-1:0]                   dispatch_aq,
    input logic [DISPATCH_WIDTH-1:0]                   dispatch_rl,

    input logic [DISPATCH_WIDTH-1:0][    SqPosWidth-1:0] slot_pos,
    input logic [DISPATCH_WIDTH-1:0][    LqPosWidth-1:0] slot_lq_tail,
    input logic [    SQ_ENTRIES-1:0][DISPATCH_WIDTH-1:0] alloc_slot,

    // Flush and departure
    input logic                    flush_valid,
    input logic [  SqPosWidth-1:0] flush_sq_tail,
    input logic [SqIndexWidth-1:0] head_index,
    input logic                    depart,
    input logic                    fence_complete,

    // Resolving address
    input logic                    resolve_valid,
    input logic                    resolve_shown,
    input logic [SqIndexWidth-1:0] resolve_index,
    input logic                    resolve_sfence,
    input logic                    resolve_second,
    input logic                    resolve_split,
    input logic                    resolve_fault,
    input logic                    resolve_uncached,

    // Store-data issue
    input  logic                    std_issue_valid,
    input  logic                    std_issue_ready,
    input  logic [SqIndexWidth-1:0] std_issue_sq_index,
    output logic                    std_fire,

    // Completion of the address pass
    input logic                    sta_done_live,
    input logic [SqIndexWidth-1:0] sta_done_index,

    // Store-address issue read
    input  logic [SqIndexWidth-1:0] sta_issue_sq_index,
    output logic                    issue_wrap,
    output logic [  SIZE_WIDTH-1:0] issue_size,
    output logic                    issue_sfence,
    output logic                    issue_reads,
    output logic                    issue_atomic,

    // Store-data read
    output logic [KIND_WIDTH-1:0] std_kind,
    output logic                  std_wrap,
    output logic                  std_addr_valid,
    output logic                  std_fault,
    output logic                  std_split,

    // Resolving entry read
    output logic [KIND_WIDTH-1:0] resolve_kind,
    output logic                  resolve_data_valid,

    // Head read
    output logic                    head_entry_valid,
    output logic [  KIND_WIDTH-1:0] head_kind,
    output logic [ROB_ID_WIDTH-1:0] head_rob_id,
    output logic                    head_done,
    output logic                    head_addr_valid,
    output logic                    head_data_valid,
    output logic                    head_split,
    output logic                    head_uncached,

    // Completion read
    output logic [  KIND_WIDTH-1:0] done_kind,
    output logic [LqIndexWidth-1:0] done_lq_index,
    output logic [ROB_ID_WIDTH-1:0] done_rob_id,

    // Forwarding view
    output logic [SQ_ENTRIES-1:0] entry_valid,
    output logic [SQ_ENTRIES-1:0] entry_wrap,
    output logic [SQ_ENTRIES-1:0] entry_data_valid,
    output logic [SQ_ENTRIES-1:0] fwd_addr_valid,
    output logic [SQ_ENTRIES-1:0] fwd_addr2_valid,
    output logic [SQ_ENTRIES-1:0] fwd_data_ready,
    output logic                  fwd_resolve_valid,
    output logic                  fwd_resolve_forwards
);

  function automatic logic writes_memory(input logic [KIND_WIDTH-1:0] kind);
    return kind == KIND_STORE || kind == KIND_SC || kind == KIND_AMO;
  endfunction

  // Entries
  logic [  SQ_ENTRIES-1:0][  KIND_WIDTH-1:0] entry_kind;
  logic [  SQ_ENTRIES-1:0][ROB_ID_WIDTH-1:0] entry_rob_id;
  logic [  SQ_ENTRIES-1:0][  SIZE_WIDTH-1:0] entry_size;
  // The aq and rl bits need no action here, because atomics run only when oldest
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  SQ_ENTRIES-1:0]                   entry_aq;
  logic [  SQ_ENTRIES-1:0]                   entry_rl;
  logic [  SQ_ENTRIES-1:0][  LqPosWidth-1:0] entry_lq_tail;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  SQ_ENTRIES-1:0]                   entry_addr_valid;
  logic [  SQ_ENTRIES-1:0]                   entry_fault;
  logic [  SQ_ENTRIES-1:0]                   entry_done;
  logic [  SQ_ENTRIES-1:0]                   entry_uncached;
  logic [  SQ_ENTRIES-1:0]                   entry_split;
  logic [  SQ_ENTRIES-1:0]                   entry_addr2_valid;

  logic [SqIndexWidth-1:0]                   std_index;

  assign std_index = std_issue_sq_index;

  // Accept store data for a live entry
  assign std_fire = std_issue_valid && std_issue_ready && entry_valid[std_index];

  // Read the fields each port needs
  assign issue_wrap = entry_wrap[sta_issue_sq_index];
  assign issue_size = entry_size[sta_issue_sq_index];
  assign issue_sfence = entry_kind[sta_issue_sq_index] == KIND_SFENCE;
  assign issue_reads = entry_kind[sta_issue_sq_index] == KIND_AMO;
  assign issue_atomic = entry_kind[sta_issue_sq_index] == KIND_SC ||
      entry_kind[sta_issue_sq_index] == KIND_AMO;

  assign std_kind = entry_kind[std_index];
  assign std_wrap = entry_wrap[std_index];
  assign std_addr_valid = entry_addr_valid[std_index];
  assign std_fault = entry_fault[std_index];
  assign std_split = entry_split[std_index];

  assign resolve_kind = entry_kind[resolve_index];
  assign resolve_data_valid = entry_data_valid[resolve_index];

  assign head_entry_valid = entry_valid[head_index];
  assign head_kind = entry_kind[head_index];
  assign head_rob_id = entry_rob_id[head_index];
  assign head_done = entry_done[head_index];
  assign head_addr_valid = entry_addr_valid[head_index];
  assign head_data_valid = entry_data_valid[head_index];
  assign head_split = entry_split[head_index];
  assign head_uncached = entry_uncached[head_index];

  assign done_kind = entry_kind[sta_done_index];
  assign done_lq_index = entry_lq_tail[sta_done_index][LqIndexWidth-1:0];
  assign done_rob_id = entry_rob_id[sta_done_index];

  // Flag the entries that can forward
  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      fwd_addr_valid[entry] = entry_addr_valid[entry] && !entry_fault[entry] &&
          !entry_uncached[entry] && writes_memory(entry_kind[entry]);
      fwd_addr2_valid[entry] = fwd_addr_valid[entry] && entry_addr2_valid[entry];
      fwd_data_ready[entry] = entry_data_valid[entry] && entry_kind[entry] == KIND_STORE;
    end
  end

  // Show a resolving address to the pipes before the fault and PMA checks of its entry. Only
  // stores, SCs, AMOs and SFENCE.VMA take the store-address pipe.
  // The flush check is left out to keep flush_sq_tail off the cancel and writeback outputs. A
  // store that a flush discards is older than no surviving load, so only loads discarded in the
  // same cycle can meet it.
  assign fwd_resolve_valid = resolve_shown && !resolve_sfence;
  assign fwd_resolve_forwards = !resolve_fault && !resolve_uncached;

  // Decode the per-entry write enables, so an idle entry's fields never load
  logic [SQ_ENTRIES-1:0] entry_alloc;
  logic [SQ_ENTRIES-1:0] resolve_enable;
  logic [SQ_ENTRIES-1:0] second_enable;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      entry_alloc[entry] = |alloc_slot[entry];
      resolve_enable[entry] = resolve_valid && !resolve_second &&
          resolve_index == SqIndexWidth'(entry);
      second_enable[entry] = resolve_valid && resolve_second &&
          resolve_index == SqIndexWidth'(entry);
    end
  end

  // Track entry lifetime
  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid <= '0;
    end else begin
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (depart && head_index == SqIndexWidth'(entry)) entry_valid[entry] <= 1'b0;
        else if (entry_valid[entry] && position_flushed(
                flush_valid,
                QUEUE_POS_MAX_WIDTH'(flush_sq_tail),
                QUEUE_POS_MAX_WIDTH'({entry_wrap[entry], SqIndexWidth'(entry)}),
                SqIndexWidth
            ))
          entry_valid[entry] <= 1'b0;
        else if (entry_alloc[entry]) entry_valid[entry] <= 1'b1;
      end
    end
  end

  // Allocate at dispatch
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (alloc_slot[entry][slot]) begin
          entry_wrap[entry]    <= slot_pos[slot][SqIndexWidth];
          entry_kind[entry]    <= dispatch_kind[slot];
          entry_rob_id[entry]  <= dispatch_rob_id[slot];
          entry_size[entry]    <= dispatch_size[slot];
          entry_aq[entry]      <= dispatch_aq[slot];
          entry_rl[entry]      <= dispatch_rl[slot];
          entry_lq_tail[entry] <= slot_lq_tail[slot];
        end
      end
    end
  end

  // Record where the address goes
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++)
    if (resolve_enable[entry]) entry_uncached[entry] <= resolve_uncached;
  end

  // Track the entry flags
  always_ff @(posedge clk) begin
    if (rst) begin
      entry_addr_valid  <= '0;
      entry_fault       <= '0;
      entry_split       <= '0;
      entry_addr2_valid <= '0;
      entry_data_valid  <= '0;
      entry_done        <= '0;
    end else begin
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (entry_alloc[entry]) begin
          entry_addr_valid[entry]  <= 1'b0;
          entry_fault[entry]       <= 1'b0;
          entry_split[entry]       <= 1'b0;
          entry_addr2_valid[entry] <= 1'b0;
          entry_data_valid[entry]  <= 1'b0;
          entry_done[entry]        <= 1'b0;
        end
        if (resolve_enable[entry]) begin
          entry_addr_valid[entry] <= 1'b1;
          entry_split[entry]      <= resolve_split;
          entry_fault[entry]      <= resolve_fault;
        end
        if (second_enable[entry] && resolve_fault) entry_fault[entry] <= 1'b1;
        if (second_enable[entry]) entry_addr2_valid[entry] <= 1'b1;
        if (std_fire && std_index == SqIndexWidth'(entry)) entry_data_valid[entry] <= 1'b1;

        // Mark completion
        if ((sta_done_live && sta_done_index == SqIndexWidth'(entry)) ||
            (fence_complete && head_index == SqIndexWidth'(entry)))
          entry_done[entry] <= 1'b1;
      end
    end
  end

endmodule
