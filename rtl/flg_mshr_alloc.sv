// MSHR lookup and allocation

module flg_mshr_alloc
  import flg_pkg::*;
#(
    parameter  int MSHR_COUNT   = 16,
    parameter  int LQ_ENTRIES   = 72,
    localparam int EntryIdWidth = $clog2(MSHR_COUNT)
) (
    input logic clk,
    input logic rst,

    // Lookups and hand-over
    flg_miss_if.mshr     miss0,
    flg_miss_if.mshr     miss1,
    flg_handover_if.mshr handover,

    // Entry status
    input logic [MSHR_COUNT-1:0]                      entry_busy,
    input logic [MSHR_COUNT-1:0]                      entry_woken,
    input logic [MSHR_COUNT-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    input logic [MSHR_COUNT-1:0]                      done_request,
    input logic [MSHR_COUNT-1:0]                      done_present,

    // Store-buffer GetM
    input  logic                       getm_valid,
    input  logic [LINE_ADDR_WIDTH-1:0] getm_line,
    input  logic [      SET_WIDTH-1:0] getm_set,
    input  logic                       getm_oldest,
    output logic                       getm_ready,

    // Entry allocation
    output logic [MSHR_COUNT-1:0]                        alloc_valid,
    output logic [MSHR_COUNT-1:0][  LINE_ADDR_WIDTH-1:0] alloc_line,
    output logic [MSHR_COUNT-1:0][        SET_WIDTH-1:0] alloc_set,
    output logic [MSHR_COUNT-1:0][PARTIAL_TAG_WIDTH-1:0] alloc_va_hash,
    output logic [MSHR_COUNT-1:0]                        alloc_handover,
    output logic [MSHR_COUNT-1:0]                        alloc_store,
    output logic                                         alloc_oldest,

    // Hand-over answers and the ROB-oldest load
    output logic [MSHR_COUNT-1:0] done_grant,
    output logic [MSHR_COUNT-1:0] oldest_waits
);

  localparam int LqIndexWidth = $clog2(LQ_ENTRIES);
  localparam int Requesters = 3;
  localparam int Picks = Requesters + 1;

  typedef enum logic [1:0] {
    HANDOVER_IDLE,
    HANDOVER_MATCH,
    HANDOVER_WAIT
  } handover_step_e;

  handover_step_e                                                handover_step;
  logic           [     LqIndexWidth-1:0]                        handover_lq_index;
  logic           [  LINE_ADDR_WIDTH-1:0]                        handover_line;
  logic           [        SET_WIDTH-1:0]                        handover_set;
  logic           [PARTIAL_TAG_WIDTH-1:0]                        handover_va_hash;
  logic           [     EntryIdWidth-1:0]                        handover_entry;
  logic                                                          handover_accept;

  logic           [       Requesters-1:0]                        request_valid;
  logic           [       Requesters-1:0][  LINE_ADDR_WIDTH-1:0] request_line;
  logic           [       Requesters-1:0][        SET_WIDTH-1:0] request_set;
  logic           [       Requesters-1:0][PARTIAL_TAG_WIDTH-1:0] request_va_hash;
  logic           [       Requesters-1:0]                        exist_any;
  logic           [       Requesters-1:0]                        exist_woken;
  logic           [       Requesters-1:0][     EntryIdWidth-1:0] exist_id;
  logic           [       Requesters-1:0]                        duplicate;
  logic           [       Requesters-1:0][                  1:0] duplicate_of;
  logic           [       Requesters-1:0]                        need;
  logic           [       Requesters-1:0]                        alloc_ok;
  logic           [       Requesters-1:0][     EntryIdWidth-1:0] alloc_id;
  logic           [            Picks-1:0]                        pick_valid;
  logic           [            Picks-1:0][     EntryIdWidth-1:0] pick_id;
  logic           [       MSHR_COUNT-1:0]                        free_mask;
  logic                                                          getm_exist;
  logic                                                          getm_accept;
  logic           [     EntryIdWidth-1:0]                        getm_id;

  // Gather requests, the hand-over first
  always_comb begin
    request_valid[0] = (handover_step == HANDOVER_MATCH);
    request_line[0] = handover_line;
    request_set[0] = handover_set;
    request_va_hash[0] = handover_va_hash;
    request_valid[1] = miss0.lookup_valid && miss0.lookup_miss;
    request_line[1] = miss0.lookup_line;
    request_set[1] = miss0.lookup_set;
    request_va_hash[1] = miss0.lookup_va_hash;
    request_valid[2] = miss1.lookup_valid && miss1.lookup_miss;
    request_line[2] = miss1.lookup_line;
    request_set[2] = miss1.lookup_set;
    request_va_hash[2] = miss1.lookup_va_hash;
  end

  // Match each request against busy entries and earlier requests
  always_comb begin
    for (int r = 0; r < Requesters; r++) begin
      exist_any[r] = 1'b0;
      exist_woken[r] = 1'b0;
      exist_id[r] = '0;
      for (int m = 0; m < MSHR_COUNT; m++) begin
        if (entry_busy[m] && (entry_line[m] == request_line[r])) begin
          exist_any[r] = 1'b1;
          exist_woken[r] = entry_woken[m];
          exist_id[r] = EntryIdWidth'(m);
        end
      end
      duplicate[r] = 1'b0;
      duplicate_of[r] = '0;
      for (int earlier = 0; earlier < r; earlier++) begin
        if (request_valid[earlier] && !exist_any[earlier] && !duplicate[r] &&
            (request_line[earlier] == request_line[r])) begin
          duplicate[r] = 1'b1;
          duplicate_of[r] = 2'(earlier);
        end
      end
      need[r] = request_valid[r] && !exist_any[r] && !duplicate[r];
    end
  end

  // Pick up to four free entries, lowest first
  always_comb begin
    free_mask = ~entry_busy;
    for (int k = 0; k < Picks; k++) begin
      pick_valid[k] = 1'b0;
      pick_id[k] = '0;
      for (int m = 0; m < MSHR_COUNT; m++) begin
        if (free_mask[m] && !pick_valid[k]) begin
          pick_valid[k] = 1'b1;
          pick_id[k] = EntryIdWidth'(m);
        end
      end
      if (pick_valid[k]) begin
        free_mask[pick_id[k]] = 1'b0;
      end
    end
  end

  // Hand out picks: the hand-over, then the store buffer, then the pipes
  // A GetM that asks takes a pick ahead of the pipes' loads even when it cannot go this cycle,
  // so the next entry to free goes to the store buffer and loads cannot starve it. The
  // hand-over only goes ahead of it with an entry that was free before the GetM asked.
  always_comb begin
    getm_exist = 1'b0;
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (entry_busy[m] && (entry_line[m] == getm_line)) begin
        getm_exist = 1'b1;
      end
    end
    for (int r = 0; r < Requesters; r++) begin
      if (need[r] && (request_line[r] == getm_line)) begin
        getm_exist = 1'b1;
      end
    end

    alloc_ok[0] = need[0] && pick_valid[0];
    alloc_id[0] = pick_id[0];
    getm_ready  = !rst && pick_valid[int'(need[0])] && !getm_exist;
    getm_id     = pick_id[int'(need[0])];
  end

  always_comb begin
    int rank;
    rank = int'(need[0]) + int'(getm_valid);
    for (int r = 1; r < Requesters; r++) begin
      alloc_ok[r] = need[r] && pick_valid[rank];
      alloc_id[r] = pick_id[rank];
      if (need[r]) begin
        rank = rank + 1;
      end
    end
    getm_accept  = getm_valid && getm_ready;
    alloc_oldest = getm_oldest;
  end

  // Route allocations to entries
  always_comb begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      alloc_valid[m] = 1'b0;
      alloc_line[m] = request_line[0];
      alloc_set[m] = request_set[0];
      alloc_va_hash[m] = request_va_hash[0];
      alloc_handover[m] = 1'b0;
      for (int r = 0; r < Requesters; r++) begin
        if (alloc_ok[r] && (alloc_id[r] == EntryIdWidth'(m))) begin
          alloc_valid[m] = 1'b1;
          alloc_line[m] = request_line[r];
          alloc_set[m] = request_set[r];
          alloc_va_hash[m] = request_va_hash[r];
          alloc_handover[m] = (r == 0);
        end
      end
    end
    for (int m = 0; m < MSHR_COUNT; m++) begin
      alloc_store[m] = getm_accept && (getm_id == EntryIdWidth'(m));
      if (alloc_store[m]) begin
        alloc_valid[m] = 1'b1;
        alloc_line[m] = getm_line;
        alloc_set[m] = getm_set;
        alloc_va_hash[m] = '0;
      end
    end
  end

  // Answer the pipes in WB
  logic [LOAD_PIPES-1:0]                   result_valid;
  logic [LOAD_PIPES-1:0]                   result_allocated;
  logic [LOAD_PIPES-1:0]                   result_merged;
  logic [LOAD_PIPES-1:0][EntryIdWidth-1:0] result_id;

  always_ff @(posedge clk) begin
    if (rst) begin
      result_valid <= '0;
      result_allocated <= '0;
      result_merged <= '0;
    end else begin
      for (int p = 0; p < LOAD_PIPES; p++) begin
        result_valid[p] <= request_valid[p+1];
        result_allocated[p] <= alloc_ok[p+1];
        // An entry whose wake has gone out takes no more loads, which then wait as full
        result_merged[p] <= (exist_any[p+1] && !exist_woken[p+1]) ||
            (duplicate[p+1] && alloc_ok[duplicate_of[p+1]]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (alloc_ok[p+1]) begin
        result_id[p] <= alloc_id[p+1];
      end else if (duplicate[p+1]) begin
        result_id[p] <= alloc_id[duplicate_of[p+1]];
      end else begin
        result_id[p] <= exist_id[p+1];
      end
    end
  end

  always_comb begin
    miss0.result_valid = result_valid[0] && !rst;
    miss0.result_allocated = result_allocated[0];
    miss0.result_merged = result_merged[0];
    miss0.result_full = !result_allocated[0] && !result_merged[0];
    miss0.result_mshr_id = MSHR_ID_WIDTH'(result_id[0]);
    miss1.result_valid = result_valid[1] && !rst;
    miss1.result_allocated = result_allocated[1];
    miss1.result_merged = result_merged[1];
    miss1.result_full = !result_allocated[1] && !result_merged[1];
    miss1.result_mshr_id = MSHR_ID_WIDTH'(result_id[1]);
  end

  // Hand a free entry to the oldest waiting load

  logic                    done_valid;
  logic [LqIndexWidth-1:0] done_lq_index;
  logic                    done_present_q;
  logic [EntryIdWidth-1:0] done_id;
  logic                    handover_done_now;

  always_comb begin
    logic [1:0] taken_picks;
    // Accept only while an entry is left after the pipes and the store buffer, since the
    // match next cycle must find one
    taken_picks = 2'(alloc_ok[1]) + 2'(alloc_ok[2]) + 2'(getm_valid);
    handover_accept = !rst && (handover_step == HANDOVER_IDLE) && handover.valid &&
        pick_valid[taken_picks];
    handover.accept = handover_accept;
    handover_done_now = (handover_step == HANDOVER_WAIT) && done_request[handover_entry];
    for (int m = 0; m < MSHR_COUNT; m++) begin
      done_grant[m]   = handover_done_now && (handover_entry == EntryIdWidth'(m));
      oldest_waits[m] = handover.oldest_valid && (handover.oldest_mshr_id == MSHR_ID_WIDTH'(m));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      handover_step <= HANDOVER_IDLE;
      done_valid <= 1'b0;
    end else begin
      done_valid <= 1'b0;
      case (handover_step)
        HANDOVER_IDLE: begin
          if (handover_accept) begin
            handover_step <= HANDOVER_MATCH;
          end
        end
        HANDOVER_MATCH: begin
          if (alloc_ok[0]) begin
            handover_step <= HANDOVER_WAIT;
          end else begin
            handover_step <= HANDOVER_IDLE;
            done_valid <= 1'b1;
          end
        end
        HANDOVER_WAIT: begin
          if (handover_done_now) begin
            handover_step <= HANDOVER_IDLE;
            done_valid <= 1'b1;
          end
        end
        default: handover_step <= HANDOVER_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (handover_accept) begin
      handover_lq_index <= handover.lq_index;
      handover_line <= handover.line;
      handover_set <= handover.set;
      handover_va_hash <= handover.va_hash;
    end
    if ((handover_step == HANDOVER_MATCH) && alloc_ok[0]) begin
      handover_entry <= alloc_id[0];
    end
    if (handover_step == HANDOVER_MATCH) begin
      done_lq_index <= handover_lq_index;
      done_present_q <= exist_woken[0];
      done_id <= exist_id[0];
    end else if (handover_done_now) begin
      done_lq_index <= handover_lq_index;
      done_present_q <= done_present[handover_entry];
      done_id <= handover_entry;
    end
  end

  always_comb begin
    handover.done_valid = done_valid && !rst;
    handover.done_lq_index = done_lq_index;
    handover.done_present = done_present_q;
    handover.done_mshr_id = MSHR_ID_WIDTH'(done_id);
  end

endmodule
