// Load queue store dependence

module flg_lq_dependence
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SQ_ENTRIES   = 48,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    input logic [LQ_ENTRIES-1:0] alloc_hit,
    input logic [LQ_ENTRIES-1:0] kill,
    output logic mdp_disabled,

    // Issue checks, parked loads and their release
    input logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] ag_lq_index,
    output logic [LOAD_PIPES-1:0] ag_dependence,
    input logic [LOAD_PIPES-1:0] park_valid,
    input logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] park_lq_index,
    input logic [LOAD_PIPES-1:0][LQ_ENTRIES-1:0] pick_onehot,
    output logic [LQ_ENTRIES-1:0] release_ready,

    // Unit interfaces
    input logic order_data_ready_valid,
    input logic [SqPosWidth-1:0] order_data_ready_sq_pos,
    input logic order_addr_ready_valid,
    input logic [SqPosWidth-1:0] order_addr_ready_sq_pos,
    input logic [SqPosWidth-1:0] order_sq_head,
    flg_mdp_if.lq mdp
);

  // Match a store whose address and data have both arrived
  function automatic logic store_ready(input logic [SqPosWidth-1:0] pos);
    return (order_data_ready_valid && order_data_ready_sq_pos == pos) ||
        (order_addr_ready_valid && order_addr_ready_sq_pos == pos);
  endfunction

  // Release waiting loads once when the predictor is switched off
  // A load waiting for forwarding data is released too, and waits again on its next pass.
  logic mdp_enable_q;

  always_ff @(posedge clk) begin
    if (rst) mdp_enable_q <= 1'b0;
    else mdp_enable_q <= mdp.enable;
  end

  assign mdp_disabled = mdp_enable_q && !mdp.enable;

  // Tie predicted loads to their store until its address and data arrive
  logic [LQ_ENTRIES-1:0] dep_valid_q;
  logic [LQ_ENTRIES-1:0][SqPosWidth-1:0] dep_pos_q;
  logic [LQ_ENTRIES-1:0] dep_set;
  logic [LQ_ENTRIES-1:0][SqPosWidth-1:0] dep_set_pos;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      dep_set[i] = 1'b0;
      dep_set_pos[i] = mdp.predict_sq_pos[0];
      for (int s = 0; s < DISPATCH_WIDTH; s++) begin
        if (mdp.predict_valid[s] && mdp.predict_lq_index[s] == LqIndexWidth'(i)) begin
          dep_set[i] = 1'b1;
          dep_set_pos[i] = mdp.predict_sq_pos[s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (rst || !mdp.enable || alloc_hit[i] || kill[i]) begin
        dep_valid_q[i] <= 1'b0;
      end else if (dep_set[i]) begin
        dep_valid_q[i] <= !store_ready(dep_set_pos[i]) &&
            !position_older(QUEUE_POS_MAX_WIDTH'(dep_set_pos[i]),
                            QUEUE_POS_MAX_WIDTH'(order_sq_head), SqIndexWidth);
      end else if (dep_valid_q[i] && (store_ready(
              dep_pos_q[i]
          ) || position_older(
              QUEUE_POS_MAX_WIDTH'(dep_pos_q[i]), QUEUE_POS_MAX_WIDTH'(order_sq_head), SqIndexWidth
          ))) begin
        dep_valid_q[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (dep_set[i]) dep_pos_q[i] <= dep_set_pos[i];
    end
  end

  // Answer the AG stages, taking the ties of the last two cycles directly
  // A load issued in the cycle after its dispatch meets its tie only in the predictor's
  // unregistered lookup. That path starts at the SSIT macro, and the issued index adds just an
  // equality compare to it.
  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      logic tied;
      tied = dep_valid_q[ag_lq_index[p]];
      for (int s = 0; s < DISPATCH_WIDTH; s++) begin
        if (mdp.predict_valid[s] && mdp.predict_lq_index[s] == ag_lq_index[p]) tied = 1'b1;
        if (mdp.tie_valid[s] && mdp.tie_lq_index[s] == ag_lq_index[p]) tied = 1'b1;
      end
      ag_dependence[p] = tied && mdp.enable;
    end
  end

  // Park tied loads without a pass until their store is ready
  logic [LQ_ENTRIES-1:0] parked_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      logic parks;
      logic picked;
      parks  = 1'b0;
      picked = 1'b0;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (park_valid[p] && park_lq_index[p] == LqIndexWidth'(i)) parks = 1'b1;
        if (pick_onehot[p][i]) picked = 1'b1;
      end
      if (rst || alloc_hit[i] || kill[i] || picked) parked_q[i] <= 1'b0;
      else if (parks) parked_q[i] <= 1'b1;
    end
  end

  // Release a parked load once its tie has cleared
  assign release_ready = parked_q & ~dep_valid_q;

endmodule
