// Store queue push order proof

module flg_sq_push_formal
  import flg_pkg::*;
#(
    parameter  int CHECK        = 0,
    parameter  int LQ_ENTRIES   = 4,
    parameter  int SQ_ENTRIES   = 4,
    parameter  int SB_ENTRIES   = 4,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    // Core
    input logic [DISPATCH_WIDTH-1:0]                      dispatch_valid,
    input logic [DISPATCH_WIDTH-1:0]                      dispatch_fence,
    input logic [DISPATCH_WIDTH-1:0][     SIZE_WIDTH-1:0] dispatch_size,
    input logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_pred,
    input logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_succ,
    input logic [DISPATCH_WIDTH-1:0]                      dispatch_fence_tso,

    input logic                        sta_issue_valid,
    input logic [    SqIndexWidth-1:0] sta_issue_sq_index,
    input logic [            XLEN-1:0] sta_issue_base,
    input logic [OFFSET_IMM_WIDTH-1:0] sta_issue_offset,
    input logic                        std_issue_valid,
    input logic [    SqIndexWidth-1:0] std_issue_sq_index,

    input logic [COMMIT_COUNT_WIDTH-1:0] commit_sq_count,
    input logic                          flush_valid,
    input logic [        SqPosWidth-1:0] flush_sq_tail,

    // Store buffer
    input logic sb_push_ready,

    // DTLB
    input logic                 tlb_page_fault,
    input logic                 tlb_access_fault,
    input logic [PPN_WIDTH-1:0] tlb_ppn
);

  localparam int IdWidth = 5;
  localparam int IdCount = 1 << IdWidth;

  flg_dc_store_if dc ();
  flg_sb_coh_if coh ();

  // Play the core around the SQ and keep a shadow of every SQ entry as the core sees it
  logic                            started;
  logic [WORD_ADDR_WIDTH-1:0]      tracked_word;
  logic [                2:0]      tracked_byte;
  logic [     SqPosWidth-1:0]      sq_tail;

  logic [     SQ_ENTRIES-1:0]      live;
  logic [     SQ_ENTRIES-1:0]      wrap;
  logic [     SQ_ENTRIES-1:0]      fence;
  logic [     SQ_ENTRIES-1:0][7:0] entry_id;
  logic [     SQ_ENTRIES-1:0]      addr_issued;
  logic [     SQ_ENTRIES-1:0]      data_issued;
  logic [     SQ_ENTRIES-1:0]      done;
  logic [     SQ_ENTRIES-1:0]      faulted;
  logic [     SQ_ENTRIES-1:0]      covers;
  logic [     SqPosWidth-1:0]      commit_pos;
  logic [        IdCount-1:0]      committed_ids;
  logic [                7:0]      next_id;

  /* verilator lint_off PINCONNECTEMPTY */
  flg_sq_core_env #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES),
      .IdWidth   (IdWidth)
  ) u_env (
      .sq_drained        (),
      .youngest_committed(),
      .*
  );
  /* verilator lint_on PINCONNECTEMPTY */

  function automatic logic [SqPosWidth-1:0] distance(input logic [SqPosWidth-1:0] from,
                                                     input logic [SqPosWidth-1:0] to);
    return to - from;
  endfunction

  // Watch the push port of the store buffer
  logic               push_valid;
  logic               push_fire;
  logic               push_tracked;
  logic [        7:0] push_byte;
  logic [IdCount-1:0] pushed_ids;
  logic [IdCount-1:0] unpushed_ids;
  logic [IdCount-1:0] oldest_unpushed;

  assign push_valid = u_env.u_sq.u_head.head_committed && u_env.u_sq.u_head.head_store;
  assign push_fire = push_valid && u_env.u_sq.sb_push_ready;
  assign push_tracked = push_fire && u_env.u_sq.push_word == tracked_word &&
      u_env.u_sq.push_byte_mask[tracked_byte];
  assign push_byte = u_env.u_sq.push_data[8*tracked_byte+:8];
  assign unpushed_ids = committed_ids & ~pushed_ids;
  assign oldest_unpushed = unpushed_ids & ~(unpushed_ids - 1'b1);

  always_ff @(posedge clk) begin
    if (rst) pushed_ids <= '0;
    else if (push_tracked) pushed_ids[push_byte[IdWidth-1:0]] <= 1'b1;
  end

  // Strengthen the induction with facts of the SQ, each asserted and proved beside the property
  logic [SqPosWidth-1:0] queue_count;
  logic [SqPosWidth-1:0] committed_count;
  logic [SQ_ENTRIES-1:0] in_queue;
  logic [SQ_ENTRIES-1:0] held;
  logic [SQ_ENTRIES-1:0] first_part_hit;
  logic [SQ_ENTRIES-1:0] second_part_hit;
  logic [SQ_ENTRIES-1:0][SqPosWidth-1:0] queue_pos;
  logic [IdCount-1:0] expect_unpushed;

  always_comb begin
    queue_count = distance(u_env.u_sq.head, u_env.u_sq.tail);
    committed_count = distance(u_env.u_sq.head, commit_pos);
    expect_unpushed = '0;
    // Place each entry by plain position arithmetic, which holds because the formal SQ has a
    // power-of-two size
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic [SqIndexWidth-1:0] offset;
      offset = SqIndexWidth'(entry) - u_env.u_sq.u_head.head_index;
      queue_pos[entry] = u_env.u_sq.head + SqPosWidth'(offset);
      in_queue[entry] = distance(u_env.u_sq.head, queue_pos[entry]) < queue_count;
      held[entry] = distance(u_env.u_sq.head, queue_pos[entry]) < committed_count;
      first_part_hit[entry] = u_env.u_sq.entry_word[entry] == tracked_word &&
          u_env.u_sq.entry_byte_mask[entry][tracked_byte];
      second_part_hit[entry] = u_env.u_sq.u_entries.entry_split[entry] && u_env.u_sq.entry_word2[entry] == tracked_word &&
          u_env.u_sq.entry_byte_mask2[entry][tracked_byte];
      if (held[entry] && !fence[entry] && covers[entry] &&
          !(SqIndexWidth'(entry) == u_env.u_sq.u_head.head_index && u_env.u_sq.u_head.head_second_q && first_part_hit[entry]))
        expect_unpushed[entry_id[entry][IdWidth-1:0]] = 1'b1;
    end
  end

  function automatic logic lowest_byte(input logic [BYTES_PER_WORD-1:0] byte_mask,
                                       input logic [2:0] offset);
    return byte_mask[offset] && (byte_mask & ((BYTES_PER_WORD'(1) << offset) - 1'b1)) == '0;
  endfunction

  // Check the pointers, the entries in use and their order
  always_comb begin
    if (CHECK <= 1 && !rst) begin
      a_commit_point : assert (u_env.u_sq.commit_pos == commit_pos && u_env.u_sq.tail == sq_tail);
      a_counts : assert (queue_count <= SqPosWidth'(SQ_ENTRIES) && committed_count <= queue_count);
      a_unpushed : assert (unpushed_ids == expect_unpushed && (pushed_ids & ~committed_ids) == '0);
      a_ids_start : assert (next_id >= 8'd1 && next_id <= 8'(IdCount));
      if (u_env.u_sq.u_head.head_second_q) begin
        a_second_head :
        assert (held[u_env.u_sq.u_head.head_index] && !fence[u_env.u_sq.u_head.head_index] &&
                u_env.u_sq.u_entries.entry_split[u_env.u_sq.u_head.head_index]);
      end
      for (int id = 0; id < IdCount; id++) begin
        if (8'(id) >= next_id) assert (!committed_ids[id]);
      end
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        assert (u_env.u_sq.entry_valid[entry] == in_queue[entry]);
        assert (live[entry] == (in_queue[entry] && !held[entry]));
        if (in_queue[entry]) begin
          assert (u_env.u_sq.entry_wrap[entry] == queue_pos[entry][SqIndexWidth] &&
                  wrap[entry] == queue_pos[entry][SqIndexWidth] &&
                  u_env.u_sq.u_entries.entry_rob_id[entry] == ROB_ID_WIDTH'(entry_id[entry]) &&
                  u_env.u_sq.u_entries.entry_kind[entry] == (fence[entry] ? KIND_FENCE : KIND_STORE) &&
                  entry_id[entry] >= 8'd1 && entry_id[entry] < next_id);
          if (data_issued[entry]) assert (u_env.u_sq.entry_data_valid[entry]);
          if (fence[entry])
            assert (!covers[entry] && !u_env.u_sq.u_entries.entry_addr_valid[entry] &&
                    !u_env.u_sq.u_entries.entry_addr2_valid[entry]);
          if (!fence[entry] && !addr_issued[entry])
            assert (!done[entry] && !u_env.u_sq.u_entries.entry_addr_valid[entry] && !covers[entry]);
          if (!fence[entry] && u_env.u_sq.u_entries.entry_addr2_valid[entry])
            assert (u_env.u_sq.u_entries.entry_addr_valid[entry] && u_env.u_sq.u_entries.entry_split[entry]);
          if (covers[entry])
            assert ((u_env.u_sq.u_entries.entry_addr_valid[entry] && first_part_hit[entry]) ||
                    (u_env.u_sq.u_entries.entry_addr2_valid[entry] && second_part_hit[entry]));
          if (!fence[entry] && !u_env.u_sq.u_entries.entry_fault[entry] &&
              ((u_env.u_sq.u_entries.entry_addr_valid[entry] && first_part_hit[entry]) ||
               (u_env.u_sq.u_entries.entry_addr2_valid[entry] && second_part_hit[entry])))
            assert (covers[entry]);
          if (!fence[entry] && u_env.u_sq.u_entries.entry_addr_valid[entry] && !u_env.u_sq.u_entries.entry_fault[entry])
            assert (u_env.u_sq.entry_byte_mask[entry] != '0 && !u_env.u_sq.u_entries.entry_uncached[entry] &&
                    (!u_env.u_sq.u_entries.entry_addr2_valid[entry] || u_env.u_sq.entry_byte_mask2[entry] != '0));
          if (data_issued[entry] && (!u_env.u_sq.u_entries.entry_addr_valid[entry] || u_env.u_sq.u_entries.entry_split[entry]))
            assert (u_env.u_sq.entry_data[entry] == {BYTES_PER_WORD{entry_id[entry]}});
          if (u_env.u_sq.u_entries.entry_addr_valid[entry] && !u_env.u_sq.u_entries.entry_split[entry] &&
              !u_env.u_sq.u_entries.entry_fault[entry]) begin
            assert (lowest_byte(
                u_env.u_sq.entry_byte_mask[entry], u_env.u_sq.u_address.entry_offset[entry]
            ));
            if (data_issued[entry] && u_env.u_sq.entry_byte_mask[entry][tracked_byte])
              assert (u_env.u_sq.entry_data[entry][8*tracked_byte+:8] == entry_id[entry]);
          end
          if (!held[entry]) assert (!committed_ids[entry_id[entry][IdWidth-1:0]]);
          for (int other = 0; other < SQ_ENTRIES; other++) begin
            if (in_queue[other] && distance(
                    u_env.u_sq.head, queue_pos[entry]
                ) < distance(
                    u_env.u_sq.head, queue_pos[other]
                ))
              assert (entry_id[entry] < entry_id[other]);
          end
        end
        if (held[entry] && !fence[entry])
          assert (done[entry] && !faulted[entry] && data_issued[entry]);
        if (held[entry] && !fence[entry] && covers[entry])
          assert (committed_ids[entry_id[entry][IdWidth-1:0]] &&
                  pushed_ids[entry_id[entry][IdWidth-1:0]] ==
                  (SqIndexWidth'(entry) == u_env.u_sq.u_head.head_index && u_env.u_sq.u_head.head_second_q &&
                   first_part_hit[entry]));
        if (in_queue[entry] && !fence[entry] && u_env.u_sq.u_entries.entry_addr2_valid[entry])
          assert (u_env.u_sq.entry_word2[entry][PAGE_OFFSET_WIDTH-4:0] ==
                  u_env.u_sq.entry_word[entry][PAGE_OFFSET_WIDTH-4:0] + 1'b1);
        if (in_queue[entry] && !fence[entry] && done[entry] && !faulted[entry]) begin
          assert (u_env.u_sq.u_entries.entry_addr_valid[entry] && !u_env.u_sq.u_entries.entry_fault[entry] &&
                  !u_env.u_sq.u_entries.entry_uncached[entry] && u_env.u_sq.entry_byte_mask[entry] != '0 &&
                  (!u_env.u_sq.u_entries.entry_split[entry] ||
                   (u_env.u_sq.u_entries.entry_addr2_valid[entry] && u_env.u_sq.entry_byte_mask2[entry] != '0)));
          assert (covers[entry] == (first_part_hit[entry] || second_part_hit[entry]));
          if (data_issued[entry] && (first_part_hit[entry] || second_part_hit[entry]))
            assert (u_env.u_sq.entry_data[entry][8*tracked_byte+:8] == entry_id[entry]);
        end
      end
    end
  end

  // Check that every operation in the address pipe belongs to a live entry that has not completed
  function automatic logic pipe_entry_open(input logic [SqPosWidth-1:0] pos);
    return live[pos[SqIndexWidth-1:0]] && wrap[pos[SqIndexWidth-1:0]] == pos[SqIndexWidth] &&
        !fence[pos[SqIndexWidth-1:0]] &&
        addr_issued[pos[SqIndexWidth-1:0]] && !done[pos[SqIndexWidth-1:0]];
  endfunction

  // List the pipe's slots, oldest last, with the part of a split store each holds
  localparam int PipeSlots = 5;
  logic [PipeSlots-1:0] slot_valid;
  logic [PipeSlots-1:0] slot_split;
  logic [PipeSlots-1:0] slot_second;
  logic [PipeSlots-1:0][SqPosWidth-1:0] slot_pos;
  logic [PipeSlots-1:0][PAGE_OFFSET_WIDTH-4:0] slot_word;

  always_comb begin
    slot_valid = {
      u_env.u_sq.u_sta_pipe.second_pending_q,
      u_env.u_sq.u_sta_pipe.skid_valid,
      u_env.u_sq.u_sta_pipe.tlb_stage_valid,
      u_env.u_sq.u_sta_pipe.third_valid,
      u_env.u_sq.u_sta_pipe.fourth_valid
    };
    slot_split = {
      1'b1,
      u_env.u_sq.u_sta_pipe.skid_op.split,
      u_env.u_sq.u_sta_pipe.tlb_stage_op.split,
      u_env.u_sq.u_sta_pipe.third_op.split,
      u_env.u_sq.u_sta_pipe.fourth_split
    };
    slot_second = {
      1'b1,
      u_env.u_sq.u_sta_pipe.skid_op.second,
      u_env.u_sq.u_sta_pipe.tlb_stage_op.second,
      u_env.u_sq.u_sta_pipe.third_op.second,
      u_env.u_sq.u_sta_pipe.fourth_second
    };
    slot_word = {
      u_env.u_sq.u_sta_pipe.second_base_q.va[PAGE_OFFSET_WIDTH-1:3],
      u_env.u_sq.u_sta_pipe.skid_op.va[PAGE_OFFSET_WIDTH-1:3],
      u_env.u_sq.u_sta_pipe.tlb_stage_op.va[PAGE_OFFSET_WIDTH-1:3],
      u_env.u_sq.u_sta_pipe.third_op.va[PAGE_OFFSET_WIDTH-1:3],
      u_env.u_sq.u_sta_pipe.fourth_va[PAGE_OFFSET_WIDTH-1:3]
    };
    slot_pos = {
      u_env.u_sq.u_sta_pipe.second_base_q.pos,
      u_env.u_sq.u_sta_pipe.skid_op.pos,
      u_env.u_sq.u_sta_pipe.tlb_stage_op.pos,
      u_env.u_sq.u_sta_pipe.third_op.pos,
      u_env.u_sq.u_sta_pipe.fourth_pos
    };
  end

  always_comb begin
    if (CHECK <= 1 && !rst) begin
      if (u_env.u_sq.u_sta_pipe.tlb_stage_valid)
        assert (pipe_entry_open(
            u_env.u_sq.u_sta_pipe.tlb_stage_op.pos
        ) && u_env.u_sq.u_sta_pipe.tlb_stage_op.byte_mask != '0);
      if (u_env.u_sq.u_sta_pipe.skid_valid)
        assert (pipe_entry_open(
            u_env.u_sq.u_sta_pipe.skid_op.pos
        ) && u_env.u_sq.u_sta_pipe.skid_op.byte_mask != '0);
      if (u_env.u_sq.u_sta_pipe.second_pending_q)
        assert (pipe_entry_open(
            u_env.u_sq.u_sta_pipe.second_base_q.pos
        ) && u_env.u_sq.u_sta_pipe.second_base_q.split &&
            !u_env.u_sq.u_sta_pipe.second_base_q.second &&
            {1'b0, u_env.u_sq.u_sta_pipe.second_base_q.va[2:0]} +
            (4'd1 << u_env.u_sq.u_sta_pipe.second_base_q.size) > 4'd8);
      if (u_env.u_sq.u_sta_pipe.third_valid)
        assert (pipe_entry_open(
            u_env.u_sq.u_sta_pipe.third_op.pos
        ) && u_env.u_sq.u_sta_pipe.third_op.byte_mask != '0);
      if (u_env.u_sq.u_sta_pipe.tlb_stage_valid && !u_env.u_sq.u_sta_pipe.tlb_stage_op.second)
        assert (lowest_byte(
            u_env.u_sq.u_sta_pipe.tlb_stage_op.byte_mask, u_env.u_sq.u_sta_pipe.tlb_stage_op.va[2:0]
        ));
      if (u_env.u_sq.u_sta_pipe.skid_valid && !u_env.u_sq.u_sta_pipe.skid_op.second)
        assert (lowest_byte(
            u_env.u_sq.u_sta_pipe.skid_op.byte_mask, u_env.u_sq.u_sta_pipe.skid_op.va[2:0]
        ));
      if (u_env.u_sq.u_sta_pipe.third_valid && !u_env.u_sq.u_sta_pipe.third_op.second)
        assert (lowest_byte(
            u_env.u_sq.u_sta_pipe.third_op.byte_mask, u_env.u_sq.u_sta_pipe.third_op.va[2:0]
        ));
      if (u_env.u_sq.u_sta_pipe.fourth_valid)
        assert (pipe_entry_open(u_env.u_sq.u_sta_pipe.fourth_pos));
      if (u_env.u_sq.u_sta_pipe.tlb_stage_valid)
        assert (!u_env.u_sq.u_sta_pipe.tlb_stage_op.sfence && !u_env.u_sq.u_sta_pipe.tlb_stage_op.atomic);
      if (u_env.u_sq.u_sta_pipe.skid_valid)
        assert (!u_env.u_sq.u_sta_pipe.skid_op.sfence && !u_env.u_sq.u_sta_pipe.skid_op.atomic);
      if (u_env.u_sq.u_sta_pipe.second_pending_q)
        assert (!u_env.u_sq.u_sta_pipe.second_base_q.sfence && !u_env.u_sq.u_sta_pipe.second_base_q.atomic);
      if (u_env.u_sq.u_sta_pipe.third_valid)
        assert (!u_env.u_sq.u_sta_pipe.third_op.sfence && !u_env.u_sq.u_sta_pipe.third_op.atomic);
      if (u_env.u_sq.u_sta_pipe.fourth_valid) assert (!u_env.u_sq.u_sta_pipe.fourth_sfence);
      if (u_env.u_sq.u_sta_pipe.fourth_valid)
        assert (u_env.u_sq.u_entries.entry_fault[u_env.u_sq.u_sta_pipe.fourth_pos[SqIndexWidth-1:0]] ==
                (u_env.u_sq.u_sta_pipe.fourth_fault ||
                 (u_env.u_sq.u_sta_pipe.fourth_second && u_env.u_sq.u_sta_pipe.first_fault_q)));
      for (int slot = 0; slot < PipeSlots; slot++) begin
        if (slot_valid[slot] && slot_second[slot] &&
            !u_env.u_sq.u_entries.entry_addr_valid[slot_pos[slot][SqIndexWidth-1:0]]) begin
          logic first_ahead;
          first_ahead = 1'b0;
          for (int other = 1; other < slot; other++) begin
            if (slot_valid[other] && slot_pos[other] == slot_pos[slot] && !slot_second[other])
              first_ahead = 1'b1;
          end
          assert (first_ahead);
        end

        // Check that a split store's second part follows its first with nothing between them
        if (slot_valid[slot] && slot <= 3 && slot_split[slot] && !slot_second[slot]) begin
          logic second_seen;
          second_seen = 1'b0;
          for (int other = slot + 1; other < PipeSlots; other++) begin
            if (slot_valid[other] && slot_pos[other] == slot_pos[slot] && slot_second[other])
              second_seen = 1'b1;
            else if (slot_valid[other]) assert (second_seen);
          end
          assert (second_seen);
        end

        // Check that nothing is ahead of a second part whose first part has left the pipe
        if (slot_valid[slot] && slot_second[slot]) begin
          logic first_in_pipe;
          first_in_pipe = 1'b0;
          for (int other = 0; other < slot; other++) begin
            if (slot_valid[other] && slot_pos[other] == slot_pos[slot] && !slot_second[other])
              first_in_pipe = 1'b1;
          end
          for (int other = 0; other < slot; other++) begin
            if (!first_in_pipe) assert (!slot_valid[other]);
          end
        end

        // Check the second part's word against the first part's, resolved or in the pipe
        if (slot_valid[slot] && slot >= 1 && slot_second[slot]) begin
          logic [PAGE_OFFSET_WIDTH-4:0] first_word;
          first_word = u_env.u_sq.entry_word[slot_pos[slot][SqIndexWidth-1:0]][PAGE_OFFSET_WIDTH-4:0];
          if (!u_env.u_sq.u_entries.entry_addr_valid[slot_pos[slot][SqIndexWidth-1:0]]) begin
            for (int other = 1; other < slot; other++) begin
              if (slot_valid[other] && slot_pos[other] == slot_pos[slot] && !slot_second[other])
                first_word = slot_word[other];
            end
          end
          if (slot == PipeSlots - 1)
            assert (slot_word[slot] == first_word);
            else assert (slot_word[slot] == first_word + 1'b1);
        end
        if (slot_valid[slot] && slot >= 1 && slot_second[slot] &&
            u_env.u_sq.u_entries.entry_addr_valid[slot_pos[slot][SqIndexWidth-1:0]] &&
            !u_env.u_sq.u_sta_pipe.third_first)
          assert (u_env.u_sq.u_entries.entry_fault[slot_pos[slot][SqIndexWidth-1:0]] ==
                  u_env.u_sq.u_sta_pipe.first_fault_q);
        if (slot_valid[slot] && slot_second[slot] &&
            u_env.u_sq.u_entries.entry_addr_valid[slot_pos[slot][SqIndexWidth-1:0]])
          assert (u_env.u_sq.u_entries.entry_split[slot_pos[slot][SqIndexWidth-1:0]]);
        if (slot_valid[slot] && slot == 0 && !slot_second[slot])
          assert (u_env.u_sq.u_entries.entry_split[slot_pos[slot][SqIndexWidth-1:0]] == slot_split[slot]);
        if (slot_valid[slot] && slot >= 1 && slot <= 3 && !slot_second[slot])
          assert (!u_env.u_sq.u_entries.entry_addr_valid[slot_pos[slot][SqIndexWidth-1:0]] &&
                  !u_env.u_sq.u_entries.entry_addr2_valid[slot_pos[slot][SqIndexWidth-1:0]] &&
                  !covers[slot_pos[slot][SqIndexWidth-1:0]]);
        if (slot_valid[slot] && slot >= 1 && slot_second[slot])
          assert (!u_env.u_sq.u_entries.entry_addr2_valid[slot_pos[slot][SqIndexWidth-1:0]]);
        if (slot_valid[slot] && slot <= 1 && (slot == 0 || slot_second[slot]))
          assert (u_env.u_sq.u_entries.entry_addr_valid[slot_pos[slot][SqIndexWidth-1:0]]);
        if (slot_valid[slot] && slot == 0 && slot_second[slot])
          assert (u_env.u_sq.u_entries.entry_addr2_valid[slot_pos[slot][SqIndexWidth-1:0]]);
        for (int other = slot + 1; other < PipeSlots; other++) begin
          if (slot_valid[slot] && slot_valid[other] && slot_pos[slot] == slot_pos[other])
            assert (slot_split[slot] && slot_split[other] && slot_second[slot] != slot_second[other]);
        end
      end
    end
  end

  // Check that the SQ and this wrapper see the same push_ready, because an undriven signal can
  // reach its readers as separate free values
  always_comb begin
    if (CHECK <= 1 && !rst && u_env.u_sq.u_head.head_store && (!u_env.u_sq.head_split || u_env.u_sq.u_head.head_second_q))
      a_push_seen : assert (u_env.u_sq.depart == push_fire);
  end

  // Check the push rules that the store buffer's own proofs assume, in the push order proof
  logic       rules_tracked;
  logic [7:0] rules_last;

  if (CHECK == 0) begin : g_push_rules
    flg_sb_push_rules #(
        .ASSUME(1'b0)
    ) u_push_rules (
        .clk           (clk),
        .rst           (rst),
        .push_valid    (u_env.u_sq.u_sb.push_valid),
        .push_ready    (u_env.u_sq.u_sb.push_ready),
        .push_word     (u_env.u_sq.u_sb.push_word),
        .push_byte_mask(u_env.u_sq.u_sb.push_byte_mask),
        .push_data     (u_env.u_sq.u_sb.push_data),
        .push_uncached (u_env.u_sq.u_sb.push_uncached),
        .tracked_word  (tracked_word),
        .tracked_byte  (tracked_byte),
        .push_tracked  (rules_tracked),
        .last_value    (rules_last)
    );
  end else begin : g_no_push_rules
    assign rules_tracked = 1'b0;
    assign rules_last    = '0;
  end

  // Rank each pushed store among the committed stores to the tracked byte. With values renamed
  // by rank, the pushes carry 1, 2, 3 and so on, which is the numbering the store buffer's
  // proofs assume.
  logic [7:0] pushed_count;
  logic [7:0] push_rank;
  logic [7:0] highest_pushed;

  always_comb begin
    pushed_count   = '0;
    push_rank      = 8'd1;
    highest_pushed = '0;
    for (int id = 0; id < IdCount; id++) begin
      if (pushed_ids[id]) begin
        pushed_count   = pushed_count + 1'b1;
        highest_pushed = 8'(id);
      end
      if (committed_ids[id] && 8'(id) < push_byte) push_rank = push_rank + 1'b1;
    end
  end

  always_comb begin
    if (CHECK == 0 && !rst) begin
      a_rules_seen : assert (rules_tracked == push_tracked && rules_last == highest_pushed);
      if (unpushed_ids != '0)
        a_pushed_below : assert ((pushed_ids & ~(oldest_unpushed - 1'b1)) == '0);
      if (push_tracked) a_push_numbered : assert (push_rank == pushed_count + 1'b1);
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (in_queue[entry]) assert ((pushed_ids >> (entry_id[entry] + 1'b1)) == '0);
      end
    end
  end

  // Push each committed store to the tracked byte once, oldest first
  always_comb begin
    if (CHECK == 0 && !rst && push_tracked) begin
      a_push_once_in_order :
      assert (push_byte < 8'(IdCount) && oldest_unpushed[push_byte[IdWidth-1:0]]);
    end
  end

  // Once the SQ holds no committed store, every committed store to the byte was pushed
  always_comb begin
    if (CHECK == 1 && !rst && started && u_env.u_sq.head == u_env.u_sq.commit_pos) begin
      a_push_reaches : assert (pushed_ids == committed_ids);
    end
  end

  // Reach pushes of two stores to the tracked byte, and one of a split store's second part
  logic [1:0] pushes;
  logic       second_part;

  always_ff @(posedge clk) begin
    if (rst) begin
      pushes      <= '0;
      second_part <= 1'b0;
    end else begin
      if (push_tracked && pushes != 2'd3) pushes <= pushes + 1'b1;
      if (push_tracked && u_env.u_sq.head_split && u_env.u_sq.u_head.head_second_q)
        second_part <= 1'b1;
    end
  end

  always_comb begin
    if (CHECK == 2 && !rst) begin
      c_two_pushes : cover (pushes == 2'd2);
      c_second_part : cover (second_part);
    end
  end

endmodule
