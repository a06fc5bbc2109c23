// Round-robin arbiter

module flg_mshr_arb #(
    parameter  int unsigned REQUESTERS = 16,
    localparam int unsigned IndexWidth = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1
) (
    input  logic                  clk,
    input  logic                  rst,
    input  logic [REQUESTERS-1:0] request,
    input  logic                  advance,
    output logic                  grant_valid,
    output logic [IndexWidth-1:0] grant_index
);

  logic [IndexWidth-1:0] pointer;
  logic [REQUESTERS-1:0] upper;
  logic                  found;

  // Pick the first request at or above the pointer, else the lowest
  always_comb begin
    for (int i = 0; i < REQUESTERS; i++) begin
      upper[i] = request[i] && (i >= int'(pointer));
    end
    grant_index = '0;
    found = 1'b0;
    for (int i = 0; i < REQUESTERS; i++) begin
      if (upper[i] && !found) begin
        grant_index = IndexWidth'(i);
        found = 1'b1;
      end
    end
    for (int i = 0; i < REQUESTERS; i++) begin
      if (request[i] && !found) begin
        grant_index = IndexWidth'(i);
        found = 1'b1;
      end
    end
    grant_valid = |request;
  end

  // Move past the winner once it is served
  always_ff @(posedge clk) begin
    if (rst) begin
      pointer <= '0;
    end else if (advance && grant_valid) begin
      if (int'(grant_index) == REQUESTERS - 1) begin
        pointer <= '0;
      end else begin
        pointer <= grant_index + 1'b1;
      end
    end
  end

endmodule
