// Load queue oldest-first pick

module flg_lq_pick #(
    parameter int ENTRIES = 72,
    localparam int IndexWidth = $clog2(ENTRIES)
) (
    input  logic [   ENTRIES-1:0] request,
    input  logic [IndexWidth-1:0] head,
    output logic                  valid,
    output logic [   ENTRIES-1:0] onehot,
    output logic [IndexWidth-1:0] index
);

  localparam int Span = 2 * ENTRIES;
  localparam int Levels = $clog2(Span);

  logic [ENTRIES-1:0] at_or_after_head;
  logic [   Span-1:0] ordered;
  logic [   Span-1:0] earlier;
  logic [   Span-1:0] first;

  // Split the ring at the head
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      at_or_after_head[i] = IndexWidth'(i) >= head;
    end
  end

  // Unroll the ring so that age order is bit order
  assign ordered = {request & ~at_or_after_head, request & at_or_after_head};

  // Build the exclusive prefix OR in log depth
  always_comb begin
    earlier = {ordered[Span-2:0], 1'b0};
    for (int level = 0; level < Levels; level++) begin
      earlier = earlier | (earlier << (1 << level));
    end
  end

  // Keep the first request and fold it back onto the ring
  assign first  = ordered & ~earlier;
  assign onehot = first[ENTRIES-1:0] | first[Span-1:ENTRIES];
  assign valid  = |request;

  // Encode the winner
  always_comb begin
    index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      index = index | ({IndexWidth{onehot[i]}} & IndexWidth'(i));
    end
  end

endmodule
