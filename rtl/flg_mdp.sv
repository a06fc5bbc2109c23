// Memory dependence predictor

module flg_mdp
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SQ_ENTRIES   = 48,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int LqPosWidth   = LqIndexWidth + 1,
    localparam int SqPosWidth   = SqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    // Dispatch
    input logic [DISPATCH_WIDTH-1:0]                 dispatch_valid,
    input logic [DISPATCH_WIDTH-1:0][KIND_WIDTH-1:0] dispatch_kind,
    input logic [DISPATCH_WIDTH-1:0][      XLEN-1:0] dispatch_pc,
    input logic [    LqPosWidth-1:0]                 lq_tail,
    input logic [    SqPosWidth-1:0]                 sq_tail,

    // Flush
    input logic                  flush_valid,
    input logic [LqPosWidth-1:0] flush_lq_tail,
    input logic [SqPosWidth-1:0] flush_sq_tail,

    // Control register
    input logic                            ctrl_write,
    input logic [CTRL_MDP_CLEAR_WIDTH-1:0] ctrl_clear_interval,
    input logic                            ctrl_enable,

    flg_mdp_if.mdp   port,
    flg_order_if.mdp order,

    // In-pipe replays for an older store's address, one per load pipe
    input logic [LOAD_PIPES-1:0]                   replay_train_valid,
    input logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] replay_train_lq_index,
    input logic [LOAD_PIPES-1:0][SqIndexWidth-1:0] replay_train_sq_index,

    output logic [1:0] evt_wait
);

  localparam int SetWidth = STORE_SET_WIDTH;
  localparam int HashWidth = SSIT_INDEX_WIDTH;
  localparam int SsitRowWidth = 64;
  localparam int SetsPerRow = 8;
  localparam int SlotWidth = $clog2(SetsPerRow);
  localparam int RowIndexWidth = HashWidth - SlotWidth;
  localparam int SsitRows = SSIT_ENTRIES / SetsPerRow;
  localparam int CopyWidth = $clog2(DISPATCH_WIDTH);
  localparam int ClearCountWidth = CTRL_MDP_CLEAR_WIDTH + 10;

  typedef struct packed {
    logic [HashWidth-1:0] hash;
    logic                 set_valid;
    logic [SetWidth-1:0]  set;
  } entry_set_t;

  typedef struct packed {
    logic [HashWidth-1:0] hash;
    logic [SetWidth-1:0]  set;
  } ssit_write_t;

  function automatic logic [LqPosWidth-1:0] lq_advance(input logic [LqPosWidth-1:0] pos,
                                                       input logic [1:0] count);
    logic [LqIndexWidth:0] sum;
    sum = {1'b0, pos[LqIndexWidth-1:0]} + LqPosWidth'(count);
    if (sum >= LqPosWidth'(LQ_ENTRIES)) begin
      sum = sum - LqPosWidth'(LQ_ENTRIES);
      return {~pos[LqIndexWidth], sum[LqIndexWidth-1:0]};
    end
    return {pos[LqIndexWidth], sum[LqIndexWidth-1:0]};
  endfunction

  function automatic logic [SqPosWidth-1:0] sq_advance(input logic [SqPosWidth-1:0] pos,
                                                       input logic [1:0] count);
    logic [SqIndexWidth:0] sum;
    sum = {1'b0, pos[SqIndexWidth-1:0]} + SqPosWidth'(count);
    if (sum >= SqPosWidth'(SQ_ENTRIES)) begin
      sum = sum - SqPosWidth'(SQ_ENTRIES);
      return {~pos[SqIndexWidth], sum[SqIndexWidth-1:0]};
    end
    return {pos[SqIndexWidth], sum[SqIndexWidth-1:0]};
  endfunction

  // Fold the instruction address above bit 0 into the SSIT index
  function automatic logic [HashWidth-1:0] pc_hash(input logic [XLEN-1:1] pc);
    logic [6*HashWidth-1:0] bits;
    logic [  HashWidth-1:0] folded;
    bits   = (6 * HashWidth)'(pc);
    folded = '0;
    for (int chunk = 0; chunk < 6; chunk++) folded = folded ^ bits[chunk*HashWidth+:HashWidth];
    return folded;
  endfunction

  // Periodic and write-triggered clear
  logic [ClearCountWidth-1:0] clear_count;
  logic [ClearCountWidth-1:0] clear_limit;
  logic                       clear_q;

  assign clear_limit = {ctrl_clear_interval, 10'd0} - 1'b1;

  always_ff @(posedge clk) begin
    if (rst) begin
      clear_count <= '0;
      clear_q     <= 1'b0;
    end else if (ctrl_write) begin
      clear_count <= '0;
      clear_q     <= 1'b1;
    end else if (ctrl_clear_interval != '0 && clear_count >= clear_limit) begin
      clear_count <= '0;
      clear_q     <= 1'b1;
    end else begin
      clear_count <= clear_count + 1'b1;
      clear_q     <= 1'b0;
    end
  end

  // Place the dispatch slots
  logic [DISPATCH_WIDTH-1:0] slot_load;
  logic [DISPATCH_WIDTH-1:0] slot_store;
  logic [DISPATCH_WIDTH-1:0][LqPosWidth-1:0] slot_lq_pos;
  logic [DISPATCH_WIDTH-1:0][SqPosWidth-1:0] slot_sq_pos;
  logic [DISPATCH_WIDTH-1:0][HashWidth-1:0] slot_hash;

  always_comb begin
    logic [1:0] lq_count;
    logic [1:0] sq_count;
    lq_count = '0;
    sq_count = '0;
    for (int s = 0; s < DISPATCH_WIDTH; s++) begin
      mem_kind_e kind;
      kind = mem_kind_e'(dispatch_kind[s]);
      slot_load[s] = dispatch_valid[s] && kind == KIND_LOAD;
      slot_store[s] = dispatch_valid[s] && kind == KIND_STORE;
      slot_lq_pos[s] = lq_advance(lq_tail, lq_count);
      slot_sq_pos[s] = sq_advance(sq_tail, sq_count);
      slot_hash[s] = pc_hash(dispatch_pc[s][XLEN-1:1]);
      if (dispatch_valid[s] && kind inside {KIND_LOAD, KIND_LR, KIND_SC, KIND_AMO}) begin
        lq_count = lq_count + 1'b1;
      end
      if (dispatch_valid[s] && !(kind inside {KIND_LOAD, KIND_LR})) begin
        sq_count = sq_count + 1'b1;
      end
    end
  end

  // Training writes, one packed row at a time to every SSIT copy
  // The macros have no write mask, so each write reads its row in one cycle and writes the
  // merged row to all copies in the next.
  localparam int PendingDepth = 4;
  localparam int PendingCountWidth = $clog2(PendingDepth + 1);

  ssit_write_t [PendingDepth-1:0] pending;
  logic [PendingCountWidth-1:0] pending_count;
  logic row_read;
  logic row_write;
  logic row_read_q;
  logic [CopyWidth-1:0] row_copy;
  logic [CopyWidth-1:0] row_copy_q;
  ssit_write_t write_entry;
  logic [RowIndexWidth-1:0] write_row;
  logic [SlotWidth-1:0] write_slot;
  logic [SsitRowWidth-1:0] write_data;

  assign row_read    = pending_count != '0 && !row_read_q;
  assign row_write   = row_read_q;
  assign write_entry = pending[0];
  assign write_row   = write_entry.hash[HashWidth-1:SlotWidth];
  assign write_slot  = write_entry.hash[SlotWidth-1:0];

  always_ff @(posedge clk) begin
    if (rst || clear_q) row_read_q <= 1'b0;
    else row_read_q <= row_read;
  end

  // Read the row from the copy of the last slot without a lookup
  always_comb begin
    row_copy = CopyWidth'(DISPATCH_WIDTH - 1);
    for (int s = 0; s < DISPATCH_WIDTH; s++) begin
      if (!slot_load[s] && !slot_store[s]) row_copy = CopyWidth'(s);
    end
  end

  always_ff @(posedge clk) begin
    if (row_read) row_copy_q <= row_copy;
  end

  // Merge the new set into the row read last cycle
  logic [DISPATCH_WIDTH-1:0][SsitRowWidth-1:0] ssit_rdata;

  always_comb begin
    write_data = ssit_rdata[row_copy_q];
    write_data[write_slot*SetWidth+:SetWidth] = write_entry.set;
  end

  // Read the SSIT copies and valid bits in the dispatch cycle
  logic [  SSIT_ENTRIES-1:0] ssit_valid;
  logic [DISPATCH_WIDTH-1:0] read_enable;
  logic [DISPATCH_WIDTH-1:0] copy_row_read;

  for (genvar s = 0; s < DISPATCH_WIDTH; s++) begin : g_copy
    assign copy_row_read[s] = row_read && row_copy == CopyWidth'(s);
    assign read_enable[s] = ctrl_enable && (slot_load[s] || slot_store[s]) && !row_write &&
        !copy_row_read[s];

    flg_ram_sp #(
        .DEPTH(SsitRows),
        .WIDTH(SsitRowWidth)
    ) u_ssit (
        .clk  (clk),
        .ce   (read_enable[s] || copy_row_read[s] || row_write),
        .we   (row_write),
        .addr (row_write || copy_row_read[s] ? write_row : slot_hash[s][HashWidth-1:SlotWidth]),
        .wdata(write_data),
        .rdata(ssit_rdata[s])
    );
  end

  // Register the slots for the table lookup
  logic [DISPATCH_WIDTH-1:0] look_load;
  logic [DISPATCH_WIDTH-1:0] look_store;
  logic [DISPATCH_WIDTH-1:0] look_set_valid;
  logic [DISPATCH_WIDTH-1:0][LqPosWidth-1:0] look_lq_pos;
  logic [DISPATCH_WIDTH-1:0][SqPosWidth-1:0] look_sq_pos;
  logic [DISPATCH_WIDTH-1:0][HashWidth-1:0] look_hash;

  always_ff @(posedge clk) begin
    if (rst) begin
      look_load  <= '0;
      look_store <= '0;
    end else begin
      look_load  <= slot_load;
      look_store <= slot_store;
    end
  end

  // Take the set of a queued training write to the same entry, the youngest first
  logic [DISPATCH_WIDTH-1:0] slot_queued;
  logic [DISPATCH_WIDTH-1:0][SetWidth-1:0] slot_queued_set;
  logic [DISPATCH_WIDTH-1:0] look_queued;
  logic [DISPATCH_WIDTH-1:0][SetWidth-1:0] look_queued_set;

  always_comb begin
    for (int s = 0; s < DISPATCH_WIDTH; s++) begin
      slot_queued[s] = 1'b0;
      slot_queued_set[s] = '0;
      for (int k = 0; k < PendingDepth; k++) begin
        if (PendingCountWidth'(k) < pending_count && pending[k].hash == slot_hash[s]) begin
          slot_queued[s] = 1'b1;
          slot_queued_set[s] = pending[k].set;
        end
      end
    end
  end

  // A read that lost its copy to a training write, or met a clear, finds no set
  always_ff @(posedge clk) begin
    for (int s = 0; s < DISPATCH_WIDTH; s++) begin
      if (slot_load[s] || slot_store[s]) begin
        look_queued[s] <= slot_queued[s];
        look_queued_set[s] <= slot_queued_set[s];
        look_set_valid[s] <= ctrl_enable && !clear_q &&
            (slot_queued[s] || (read_enable[s] && ssit_valid[slot_hash[s]]));
        look_lq_pos[s] <= slot_lq_pos[s];
        look_sq_pos[s] <= slot_sq_pos[s];
        look_hash[s] <= slot_hash[s];
      end
    end
  end

  // Look up the last store of each load's set
  logic [DISPATCH_WIDTH-1:0][SetWidth-1:0] look_set;
  logic [DISPATCH_WIDTH-1:0] look_live;
  logic [DISPATCH_WIDTH-1:0] look_set_known;
  logic [DISPATCH_WIDTH-1:0] dep_valid;
  logic [DISPATCH_WIDTH-1:0][SqPosWidth-1:0] dep_pos;
  logic [LFST_ENTRIES-1:0] lfst_valid;
  logic [LFST_ENTRIES-1:0][SqPosWidth-1:0] lfst_pos;

  function automatic logic store_ready_now(input logic [SqPosWidth-1:0] pos);
    return (order.data_ready_valid && order.data_ready_sq_pos == pos) ||
        (order.addr_ready_valid && order.addr_ready_sq_pos == pos);
  endfunction

  always_comb begin
    for (int s = 0; s < DISPATCH_WIDTH; s++) begin
      logic [SqPosWidth-1:0] table_pos;
      look_set[s] = look_queued[s] ? look_queued_set[s] :
          ssit_rdata[s][look_hash[s][SlotWidth-1:0]*SetWidth+:SetWidth];
      look_live[s] = (look_load[s] || look_store[s]) && !clear_q &&
          !(look_load[s] && position_flushed(
        flush_valid,
        QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
        QUEUE_POS_MAX_WIDTH'(look_lq_pos[s]),
        LqIndexWidth
      )) && !(look_store[s] && position_flushed(
        flush_valid,
        QUEUE_POS_MAX_WIDTH'(flush_sq_tail),
        QUEUE_POS_MAX_WIDTH'(look_sq_pos[s]),
        SqIndexWidth
      ));
      look_set_known[s] = look_live[s] && look_set_valid[s];

      // Take the youngest older store of the same set in this group, else the table
      table_pos = lfst_pos[look_set[s]];
      dep_valid[s] = lfst_valid[look_set[s]] && !store_ready_now(table_pos) && !position_older(
          QUEUE_POS_MAX_WIDTH'(table_pos), QUEUE_POS_MAX_WIDTH'(order.sq_head), SqIndexWidth);
      dep_pos[s] = table_pos;
      for (int older = 0; older < s; older++) begin
        if (look_store[older] && look_set_known[older] && look_set[older] == look_set[s]) begin
          dep_valid[s] = 1'b1;
          dep_pos[s]   = look_sq_pos[older];
        end
      end
      dep_valid[s] = dep_valid[s] && look_load[s] && look_set_known[s] && ctrl_enable;
    end
  end

  // Offer the ties to the AG stages before they are registered
  always_comb begin
    for (int s = 0; s < DISPATCH_WIDTH; s++) begin
      port.tie_valid[s] = dep_valid[s];
      port.tie_lq_index[s] = look_lq_pos[s][LqIndexWidth-1:0];
    end
  end

  // Register the predictions for the LQ
  always_ff @(posedge clk) begin
    if (rst) begin
      port.predict_valid <= '0;
    end else begin
      port.predict_valid <= dep_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < DISPATCH_WIDTH; s++) begin
      if (dep_valid[s]) begin
        port.predict_lq_index[s] <= look_lq_pos[s][LqIndexWidth-1:0];
        port.predict_sq_pos[s]   <= dep_pos[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) evt_wait <= '0;
    else evt_wait <= 2'(dep_valid[0]) + 2'(dep_valid[1]) + 2'(dep_valid[2]);
  end

  // Record each dispatched store as the last of its set
  always_ff @(posedge clk) begin
    for (int e = 0; e < LFST_ENTRIES; e++) begin
      logic                  write;
      logic [SqPosWidth-1:0] write_pos;
      write = 1'b0;
      write_pos = lfst_pos[e];
      for (int s = 0; s < DISPATCH_WIDTH; s++) begin
        if (look_store[s] && look_set_known[s] && look_set[s] == SetWidth'(e)) begin
          write = 1'b1;
          write_pos = look_sq_pos[s];
        end
      end
      if (rst || clear_q) begin
        lfst_valid[e] <= 1'b0;
      end else if (write) begin
        lfst_valid[e] <= 1'b1;
      end else if (store_ready_now(
              lfst_pos[e]
          ) || position_flushed(
              flush_valid,
              QUEUE_POS_MAX_WIDTH'(flush_sq_tail),
              QUEUE_POS_MAX_WIDTH'(lfst_pos[e]),
              SqIndexWidth
          )) begin
        lfst_valid[e] <= 1'b0;
      end
      if (write) lfst_pos[e] <= write_pos;
    end
  end

  // Keep the PC hash and set of every queued load and store for training
  entry_set_t [LQ_ENTRIES-1:0] load_set;
  entry_set_t [SQ_ENTRIES-1:0] store_set;

  always_ff @(posedge clk) begin
    for (int s = 0; s < DISPATCH_WIDTH; s++) begin
      if (look_load[s]) begin
        load_set[look_lq_pos[s][LqIndexWidth-1:0]] <= '{
            hash: look_hash[s],
            set_valid: look_set_known[s],
            set: look_set[s]
        };
      end
      if (look_store[s]) begin
        store_set[look_sq_pos[s][SqIndexWidth-1:0]] <= '{
            hash: look_hash[s],
            set_valid: look_set_known[s],
            set: look_set[s]
        };
      end
    end
  end

  // Merge the violating store and load into one set
  logic                           train_q;
  logic        [LqIndexWidth-1:0] train_lq_index_q;
  logic        [SqIndexWidth-1:0] train_sq_index_q;
  logic        [    SetWidth-1:0] next_set;
  entry_set_t                     train_load;
  entry_set_t                     train_store;
  ssit_write_t [             1:0] train_write;
  logic        [             1:0] train_write_valid;

  // Take one training a cycle, the ordering violation ahead of the pipes in order
  logic                           train_take;
  logic        [LqIndexWidth-1:0] train_lq_index;
  logic        [SqIndexWidth-1:0] train_sq_index;

  always_comb begin
    train_take = port.train_valid;
    train_lq_index = port.train_lq_index;
    train_sq_index = port.train_sq_index;
    for (int pipe = LOAD_PIPES - 1; pipe >= 0; pipe--) begin
      if (!port.train_valid && replay_train_valid[pipe]) begin
        train_take = 1'b1;
        train_lq_index = replay_train_lq_index[pipe];
        train_sq_index = replay_train_sq_index[pipe];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) train_q <= 1'b0;
    else train_q <= train_take && ctrl_enable;
  end

  always_ff @(posedge clk) begin
    if (train_take) begin
      train_lq_index_q <= train_lq_index;
      train_sq_index_q <= train_sq_index;
    end
  end

  always_comb begin
    train_load = load_set[train_lq_index_q];
    train_store = store_set[train_sq_index_q];
    train_write[0] = '{hash: train_load.hash, set: next_set};
    train_write[1] = '{hash: train_store.hash, set: next_set};
    train_write_valid = 2'b11;
    if (train_load.set_valid && train_store.set_valid) begin
      train_write[0].set   = train_store.set;
      train_write[1].set   = train_load.set;
      train_write_valid[0] = train_store.set < train_load.set;
      train_write_valid[1] = train_load.set < train_store.set;
    end else if (train_load.set_valid) begin
      train_write[1].set   = train_load.set;
      train_write_valid[0] = 1'b0;
    end else if (train_store.set_valid) begin
      train_write[0].set   = train_store.set;
      train_write_valid[1] = 1'b0;
    end
  end

  // Queue the writes; a violation that finds no room for its writes is not trained
  ssit_write_t [PendingDepth-1:0] pending_next;
  logic [PendingCountWidth-1:0] pending_count_next;
  logic [PendingCountWidth-1:0] train_count;
  logic train_accept;

  always_comb begin
    train_count = PendingCountWidth'(train_write_valid[0]) + PendingCountWidth'(train_write_valid[1]);
    pending_next = pending;
    pending_count_next = pending_count;
    if (row_write) begin
      for (int k = 0; k < PendingDepth - 1; k++) pending_next[k] = pending[k+1];
      pending_count_next = pending_count - 1'b1;
    end
    train_accept = train_q && train_count != '0 &&
        pending_count_next + train_count <= PendingCountWidth'(PendingDepth);
    if (train_accept) begin
      for (int w = 0; w < 2; w++) begin
        if (train_write_valid[w]) begin
          pending_next[pending_count_next[PendingCountWidth-2:0]] = train_write[w];
          pending_count_next = pending_count_next + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      pending_count <= '0;
      next_set <= '0;
    end else begin
      pending_count <= pending_count_next;
      if (train_accept && !train_load.set_valid && !train_store.set_valid)
        next_set <= next_set + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_write || train_accept) pending <= pending_next;
  end

  // Keep the SSIT valid bits in flops, so a clear takes one cycle
  always_ff @(posedge clk) begin
    if (rst || clear_q) ssit_valid <= '0;
    else if (row_write) ssit_valid[write_entry.hash] <= 1'b1;
  end

  // Tell the LQ whether loads may wait
  always_ff @(posedge clk) begin
    if (rst) port.enable <= 1'b0;
    else port.enable <= ctrl_enable;
  end

endmodule
