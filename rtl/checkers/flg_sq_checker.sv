// Store queue checker

module flg_sq_checker
  import flg_pkg::*;
#(
    parameter  int SQ_ENTRIES   = 48,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqCountWidth = $clog2(SQ_ENTRIES + 1),
    localparam int SqPosWidth   = SqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    input logic [        SQ_ENTRIES-1:0]                 entry_valid,
    input logic [        SQ_ENTRIES-1:0][KIND_WIDTH-1:0] entry_kind,
    input logic [        SQ_ENTRIES-1:0]                 entry_done,
    input logic [        SQ_ENTRIES-1:0]                 entry_data_valid,
    input logic [        SQ_ENTRIES-1:0]                 entry_fault,
    input logic [        SqPosWidth-1:0]                 head,
    input logic [        SqPosWidth-1:0]                 tail,
    input logic [        SqPosWidth-1:0]                 commit_pos,
    input logic [        SqPosWidth-1:0]                 sq_tail,
    input logic [      SqCountWidth-1:0]                 sq_free_count,
    input logic [    DISPATCH_WIDTH-1:0]                 slot_take,
    input logic                                          depart,
    input logic                                          head_store,
    input logic                                          sb_push_valid,
    input logic                                          sb_push_ready,
    input logic                                          split_first_push,
    input logic                                          split_second_pending,
    input logic [COMMIT_COUNT_WIDTH-1:0]                 commit_sq_count,
    input logic                                          flush_valid,
    input logic [        SqPosWidth-1:0]                 flush_sq_tail,
    input logic                                          st_done_valid,
    input logic [      SqIndexWidth-1:0]                 st_done_sq_index,
    input logic                                          dispatch_ready,
    input logic                                          sta_issue_ready,
    input logic                                          std_issue_ready,
    input logic                                          flush_req_valid,
    input logic                                          sfence_req_valid,
    input logic                                          sfence_req_ready,
    input logic [         VPN_WIDTH-1:0]                 sfence_req_vpn,
    input logic                                          sfence_done,
    input logic                                          nonspec_busy
);

  function automatic int unsigned distance(input logic [SqPosWidth-1:0] from,
                                           input logic [SqPosWidth-1:0] to);
    int unsigned from_linear;
    int unsigned to_linear;
    from_linear = 32'(from[SqIndexWidth-1:0]) + (from[SqIndexWidth] ? SQ_ENTRIES : 0);
    to_linear   = 32'(to[SqIndexWidth-1:0]) + (to[SqIndexWidth] ? SQ_ENTRIES : 0);
    return (to_linear + 2 * SQ_ENTRIES - from_linear) % (2 * SQ_ENTRIES);
  endfunction

  function automatic logic [SqIndexWidth-1:0] index_at(input logic [SqIndexWidth-1:0] index,
                                                       input int unsigned step);
    return SqIndexWidth'((32'(index) + step) % SQ_ENTRIES);
  endfunction

  // Occupancy agrees with the pointers, the entries and the published count
  always_ff @(posedge clk) begin
    if (!rst) begin
      assert ($countones(entry_valid) == distance(head, tail))
      else
        $error(
            "SQ holds %0d entries between pointers %0d apart",
            $countones(
                entry_valid
            ),
            distance(
                head, tail
            )
        );
      assert (distance(head, tail) <= SQ_ENTRIES)
      else $error("SQ pointers more than %0d apart", SQ_ENTRIES);
      assert (32'(sq_free_count) == SQ_ENTRIES - distance(head, tail))
      else
        $error(
            "sq_free_count %0d disagrees with occupancy %0d", sq_free_count, distance(head, tail)
        );
      assert (sq_tail == tail)
      else $error("published SQ tail differs from the internal tail");
      assert (distance(head, commit_pos) <= distance(head, tail))
      else $error("SQ commit point beyond the tail");
      for (int step = 0; step < SQ_ENTRIES; step++)
      if (step < distance(head, tail))
        assert (entry_valid[index_at(head[SqIndexWidth-1:0], step)])
        else
          $error(
              "SQ entry %0d inside the queue is not valid", index_at(head[SqIndexWidth-1:0], step)
          );
    end
  end

  // Dispatch stays within the free count
  assert property (@(posedge clk) disable iff (rst) $countones(
      u_alloc.slot_take
  ) <= 32'(sq_free_count))
  else $error("SQ dispatch beyond the free count");

  // Commit only completed entries, and completed stores with data
  always_ff @(posedge clk) begin
    if (!rst)
      for (int step = 0; step < 3; step++)
      if (step < 32'(commit_sq_count)) begin
        automatic logic [SqIndexWidth-1:0] index = index_at(commit_pos[SqIndexWidth-1:0], step);
        assert (entry_valid[index] && entry_done[index] && !entry_fault[index] &&
                  (entry_kind[index] != KIND_STORE || entry_data_valid[index]))
        else $error("commit of SQ entry %0d before it completed", index);
      end
  end

  // Flushes never reach committed entries
  assert property (@(posedge clk) disable iff (rst) flush_valid |-> distance(
      head, flush_sq_tail
  ) >= distance(
      head, commit_pos
  ) && distance(
      head, flush_sq_tail
  ) <= distance(
      head, tail
  ))
  else $error("flush tail outside the uncommitted part of the SQ");

  // Each committed store enters the store buffer once, as the head leaves
  assert property (@(posedge clk) disable iff (rst)
                   (sb_push_valid && sb_push_ready) |-> (depart && head_store) || split_first_push)
  else $error("store buffer push without the SQ head leaving");

  // The second part of a split store follows its first part at the head
  assert property (@(posedge clk) disable iff (rst)
                   (sb_push_valid && sb_push_ready && split_first_push) |=> split_second_pending)
  else $error("split store first part pushed without its second part waiting");

  assert property (@(posedge clk) disable iff (rst)
                   split_second_pending |-> sb_push_valid && head != commit_pos)
  else $error("split store second part waiting without a committed head");

  assert property (@(posedge clk) disable iff (rst)
                   (depart && head_store) |-> sb_push_valid && sb_push_ready)
  else $error("committed store left the SQ without entering the store buffer");

  assert property (@(posedge clk) disable iff (rst) depart |-> head != commit_pos)
  else $error("uncommitted SQ entry left the queue");

  assert property (@(posedge clk) disable iff (rst) depart |=> distance($past(head), head) == 1)
  else $error("SQ head moved by more than one entry");

  // Completion once per live entry
  assert property (@(posedge clk) disable iff (rst)
                   st_done_valid |-> entry_valid[st_done_sq_index] && !entry_done[st_done_sq_index])
  else $error("completion for SQ entry %0d that is empty or already complete", st_done_sq_index);

  // SFENCE.VMA request is held until taken, and marks the block busy
  assert property (@(posedge clk) disable iff (rst)
                   sfence_req_valid && !sfence_req_ready |=> sfence_req_valid &&
                   $stable(
      sfence_req_vpn
  ))
  else $error("SFENCE.VMA request dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (rst) sfence_req_valid |-> nonspec_busy)
  else $error("SFENCE.VMA request without nonspec_busy");

  // A taken SFENCE.VMA request is not sent again, and the block stays busy until it is done
  logic sfence_taken;

  always_ff @(posedge clk) begin
    if (rst) sfence_taken <= 1'b0;
    else if (sfence_done) sfence_taken <= 1'b0;
    else if (sfence_req_valid && sfence_req_ready) sfence_taken <= 1'b1;
  end

  a_sfence_once :
  assert property (@(posedge clk) disable iff (rst) sfence_taken |-> !sfence_req_valid)
  else $error("SFENCE.VMA request sent again before the taken one was done");

  a_sfence_busy :
  assert property (@(posedge clk) disable iff (rst) sfence_taken |-> nonspec_busy)
  else $error("nonspec_busy fell while a taken SFENCE.VMA request was not done");

  // Reset holds every ready low and every valid low
  assert property (@(posedge clk) rst |-> !dispatch_ready && !sta_issue_ready && !std_issue_ready &&
                   !st_done_valid && !flush_req_valid && !sfence_req_valid)
  else $error("SQ ready or valid output high in reset");

  // Count full-queue cycles and flushes that keep a full queue
  int unsigned full_cycles;
  int unsigned full_flushes;

  always_ff @(posedge clk) begin
    if (rst) begin
      full_cycles  <= 0;
      full_flushes <= 0;
    end else if (distance(head, tail) == SQ_ENTRIES) begin
      full_cycles <= full_cycles + 1;
      if (flush_valid && flush_sq_tail == tail) full_flushes <= full_flushes + 1;
    end
  end

  final
    $display(
        "sq checker: SQ full for %0d cycles, %0d flushes kept a full SQ", full_cycles, full_flushes
    );

endmodule

bind flg_sq flg_sq_checker #(
    .SQ_ENTRIES(SQ_ENTRIES)
) u_sq_checker (
    .clk                 (clk),
    .rst                 (rst),
    .entry_valid         (entry_valid),
    .entry_kind          (u_entries.entry_kind),
    .entry_done          (u_entries.entry_done),
    .entry_data_valid    (entry_data_valid),
    .entry_fault         (u_entries.entry_fault),
    .head                (head),
    .tail                (tail),
    .commit_pos          (commit_pos),
    .sq_tail             (sq_tail),
    .sq_free_count       (sq_free_count),
    .slot_take           (u_alloc.slot_take),
    .depart              (depart),
    .head_store          (u_head.head_store),
    .sb_push_valid       (push_valid),
    .sb_push_ready       (sb_push_ready),
    .split_first_push    (head_split && !u_head.head_second_q),
    .split_second_pending(u_head.head_second_q),
    .commit_sq_count     (commit_sq_count),
    .flush_valid         (flush_valid),
    .flush_sq_tail       (flush_sq_tail),
    .st_done_valid       (st_done_valid),
    .st_done_sq_index    (st_done_sq_index),
    .dispatch_ready      (dispatch_ready),
    .sta_issue_ready     (sta_issue_ready),
    .std_issue_ready     (std_issue_ready),
    .flush_req_valid     (flush_req_valid),
    .sfence_req_valid    (sfence.req_valid),
    .sfence_req_ready    (sfence.req_ready),
    .sfence_req_vpn      (sfence.req_vpn),
    .sfence_done         (sfence.done),
    .nonspec_busy        (nonspec_busy)
);

bind flg_sq_entries flg_hold_checker #(
    .NAME   ("flg_sq ROB id"),
    .ENTRIES(SQ_ENTRIES),
    .WIDTH  (ROB_ID_WIDTH)
) u_rob_id_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (entry_alloc),
    .payload(entry_rob_id)
);

bind flg_sq_entries flg_hold_checker #(
    .NAME   ("flg_sq kind"),
    .ENTRIES(SQ_ENTRIES),
    .WIDTH  (KIND_WIDTH)
) u_kind_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (entry_alloc),
    .payload(entry_kind)
);

bind flg_sq_address flg_hold_checker #(
    .NAME   ("flg_sq address"),
    .ENTRIES(SQ_ENTRIES),
    .WIDTH  (WORD_ADDR_WIDTH)
) u_word_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (resolve_enable),
    .payload(entry_word)
);

bind flg_sq_address flg_hold_checker #(
    .NAME   ("flg_sq byte mask"),
    .ENTRIES(SQ_ENTRIES),
    .WIDTH  (BYTES_PER_WORD)
) u_mask_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (resolve_enable),
    .payload(entry_byte_mask)
);

bind flg_sq_data flg_hold_checker #(
    .NAME   ("flg_sq data"),
    .ENTRIES(SQ_ENTRIES),
    .WIDTH  (WORD_WIDTH)
) u_data_hold (
    .clk    (clk),
    .rst    (rst),
    .enable (data_enable),
    .payload(entry_data)
);
