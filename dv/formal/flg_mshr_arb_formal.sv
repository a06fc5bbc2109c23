// Round-robin arbiter fairness proof

module flg_mshr_arb_formal #(
    parameter  int unsigned REQUESTERS = 2,
    localparam int unsigned IndexWidth = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1
) (
    input logic                  clk,
    input logic                  rst,
    input logic [REQUESTERS-1:0] request,
    input logic                  advance
);

  logic                  grant_valid;
  logic [IndexWidth-1:0] grant_index;

  flg_mshr_arb #(
      .REQUESTERS(REQUESTERS)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (request),
      .advance    (advance),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  // Start in reset
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Count the others served while a requester keeps asking
  logic [REQUESTERS-1:0][IndexWidth:0] passed_over;

  always_ff @(posedge clk) begin
    for (int i = 0; i < REQUESTERS; i++) begin
      if (rst || !request[i] || (advance && grant_index == IndexWidth'(i))) passed_over[i] <= '0;
      else if (advance && grant_valid && passed_over[i] != '1)
        passed_over[i] <= passed_over[i] + 1'b1;
    end
  end

  // Grant only a request, and pass a waiting requester over at most REQUESTERS - 1 times
  always_comb begin
    if (!rst) a_grant_request : assert (!grant_valid || request[grant_index]);
  end

  for (genvar i = 0; i < REQUESTERS; i++) begin : g_requester
    always_comb begin
      if (!rst) a_passed_over : assert (passed_over[i] < (IndexWidth + 1)'(REQUESTERS));
    end
  end

endmodule
