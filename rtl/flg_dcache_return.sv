// L1 data return

module flg_dcache_return
  import flg_pkg::*;
#(
    parameter int L1_WAYS = 8,
    localparam int MacrosPerLane = L1_WAYS / 2
) (
    input logic clk,
    input logic rst,

    input logic [DATA_BANKS-1:0][LANES_PER_BANK-1:0][MacrosPerLane-1:0][LANE_WIDTH-1:0] data_rdata,

    // TLB stage reads
    input logic [LOAD_PIPES-1:0]                 tlb_read,
    input logic [LOAD_PIPES-1:0][BANK_WIDTH-1:0] tlb_bank_q,
    input logic [LOAD_PIPES-1:0][ WAY_WIDTH-1:0] predict_way,

    // DATA stage results
    input logic [LOAD_PIPES-1:0]                     data_live,
    input logic [LOAD_PIPES-1:0]                     data_hit,
    input logic [LOAD_PIPES-1:0]                     data_mispredict,
    input logic [LOAD_PIPES-1:0]                     data_read_q,
    input logic [LOAD_PIPES-1:0][     SET_WIDTH-1:0] data_set_q,
    input logic [LOAD_PIPES-1:0][    BANK_WIDTH-1:0] data_bank_q,
    input logic [LOAD_PIPES-1:0][LANES_PER_BANK-1:0] data_lanes_q,
    input logic [LOAD_PIPES-1:0][     WAY_WIDTH-1:0] data_way,
    input logic [LOAD_PIPES-1:0][     WAY_WIDTH-1:0] data_read_way_q,

    // Re-reads after a way mispredict
    output logic [LOAD_PIPES-1:0]                     reread_valid_q,
    output logic [LOAD_PIPES-1:0][     SET_WIDTH-1:0] reread_set_q,
    output logic [LOAD_PIPES-1:0][    BANK_WIDTH-1:0] reread_bank_q,
    output logic [LOAD_PIPES-1:0][     WAY_WIDTH-1:0] reread_way_q,
    output logic [LOAD_PIPES-1:0][LANES_PER_BANK-1:0] reread_lanes_q,

    // WB stage words
    output logic [LOAD_PIPES-1:0]                 wb_data_valid,
    output logic [LOAD_PIPES-1:0][WORD_WIDTH-1:0] wb_data,

    // Merge read answer
    input  logic                  merge_take,
    input  logic [BANK_WIDTH-1:0] merge_bank,
    input  logic [ WAY_WIDTH-1:0] merge_way,
    output logic                  merge_resp_valid,
    output logic [WORD_WIDTH-1:0] merge_resp_data,

    // Line read and its answer
    input  logic                  read_valid,
    input  logic                  read_snoop,
    input  logic                  read_ready,
    input  logic                  read_beat,
    input  logic [ WAY_WIDTH-1:0] read_way,
    output logic                  read_urgent,
    output logic                  read_resp_valid,
    output logic                  read_resp_beat,
    output logic [BEAT_WIDTH-1:0] read_resp_data,

    output logic [2:0] evt_data_way_reads
);

  localparam int ReadWaitBound = 8;
  localparam int ReadWaitWidth = $clog2(ReadWaitBound + 1);
  localparam int HalfBanks = DATA_BANKS / 2;

  typedef logic [DATA_BANKS-1:0][LANES_PER_BANK-1:0][MacrosPerLane-1:0][LANE_WIDTH-1:0] data_rd_t;

  function automatic logic [WORD_WIDTH-1:0] bank_word(
      input data_rd_t rdata, input logic [BANK_WIDTH-1:0] bank, input logic [WAY_WIDTH-1:0] way);
    logic [WORD_WIDTH-1:0] word;
    word = '0;
    for (int macro = 0; macro < MacrosPerLane; macro++) begin
      if (way >> 1 == WAY_WIDTH'(macro)) begin
        for (int lane = 0; lane < LANES_PER_BANK; lane++) begin
          word[lane*LANE_WIDTH+:LANE_WIDTH] = rdata[bank][lane][macro];
        end
      end
    end
    return word;
  endfunction

  logic [LOAD_PIPES-1:0]                 reread_out_valid_q;
  logic [LOAD_PIPES-1:0][BANK_WIDTH-1:0] reread_out_bank_q;
  logic [LOAD_PIPES-1:0][ WAY_WIDTH-1:0] reread_out_way_q;
  logic [LOAD_PIPES-1:0]                 wb_valid_q;
  logic [LOAD_PIPES-1:0][WORD_WIDTH-1:0] wb_word_q;

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_pipe
    // Re-read the hit way next cycle
    always_ff @(posedge clk) begin
      if (rst) reread_valid_q[pipe] <= 1'b0;
      else reread_valid_q[pipe] <= data_mispredict[pipe];
    end

    always_ff @(posedge clk) begin
      if (data_mispredict[pipe]) begin
        reread_set_q[pipe]   <= data_set_q[pipe];
        reread_bank_q[pipe]  <= data_bank_q[pipe];
        reread_way_q[pipe]   <= data_way[pipe];
        reread_lanes_q[pipe] <= data_lanes_q[pipe];
      end
    end

    always_ff @(posedge clk) begin
      if (rst) reread_out_valid_q[pipe] <= 1'b0;
      else reread_out_valid_q[pipe] <= reread_valid_q[pipe];
    end

    always_ff @(posedge clk) begin
      if (reread_valid_q[pipe]) begin
        reread_out_bank_q[pipe] <= reread_bank_q[pipe];
        reread_out_way_q[pipe]  <= reread_way_q[pipe];
      end
    end

    // WB stage: register the predicted way's word
    always_ff @(posedge clk) begin
      if (rst) wb_valid_q[pipe] <= 1'b0;
      else wb_valid_q[pipe] <= data_hit[pipe] && !data_mispredict[pipe] && data_read_q[pipe];
    end

    always_ff @(posedge clk) begin
      if (data_live[pipe] && data_read_q[pipe]) begin
        wb_word_q[pipe] <= bank_word(data_rdata, data_bank_q[pipe], data_read_way_q[pipe]);
      end
    end

    assign wb_data_valid[pipe] = wb_valid_q[pipe] || reread_out_valid_q[pipe];
    assign wb_data[pipe] = reread_out_valid_q[pipe] ? bank_word(
        data_rdata, reread_out_bank_q[pipe], reread_out_way_q[pipe]
    ) : wb_word_q[pipe];
  end

  // Merge read answer
  logic                  merge_resp_valid_q;
  logic [BANK_WIDTH-1:0] merge_resp_bank_q;
  logic [ WAY_WIDTH-1:0] merge_resp_way_q;

  always_ff @(posedge clk) begin
    if (rst) merge_resp_valid_q <= 1'b0;
    else merge_resp_valid_q <= merge_take;
  end

  always_ff @(posedge clk) begin
    if (merge_take) begin
      merge_resp_bank_q <= merge_bank;
      merge_resp_way_q  <= merge_way;
    end
  end

  assign merge_resp_valid = merge_resp_valid_q;
  assign merge_resp_data  = bank_word(data_rdata, merge_resp_bank_q, merge_resp_way_q);

  // Line read answer
  logic                 read_take;
  logic                 read_resp_valid_q;
  logic                 read_resp_beat_q;
  logic [WAY_WIDTH-1:0] read_resp_way_q;

  assign read_take = read_valid && read_ready;

  always_ff @(posedge clk) begin
    if (rst) read_resp_valid_q <= 1'b0;
    else read_resp_valid_q <= read_take;
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      read_resp_beat_q <= read_beat;
      read_resp_way_q  <= read_way;
    end
  end

  always_comb begin
    for (int part = 0; part < HalfBanks; part++) begin
      read_resp_data[part*WORD_WIDTH+:WORD_WIDTH] =
          bank_word(data_rdata, {read_resp_beat_q, (BANK_WIDTH - 1)'(part)}, read_resp_way_q);
    end
  end

  assign read_resp_valid = read_resp_valid_q;
  assign read_resp_beat  = read_resp_beat_q;

  // Raise a waiting writeback read past its bound
  logic [ReadWaitWidth-1:0] read_wait_q;

  assign read_urgent = read_wait_q == ReadWaitWidth'(ReadWaitBound);

  always_ff @(posedge clk) begin
    if (rst || !read_valid || read_snoop || read_ready) read_wait_q <= '0;
    else if (!read_urgent) read_wait_q <= read_wait_q + 1'b1;
  end

  // Count data-way reads
  logic [2:0] way_reads;

  always_comb begin
    int count;
    count = int'(merge_take);
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      count += int'(tlb_read[pipe]) + int'(reread_valid_q[pipe]);
    end
    if (tlb_read[0] && tlb_read[1] && tlb_bank_q[0] == tlb_bank_q[1] &&
        predict_way[0] == predict_way[1]) begin
      count -= 1;
    end
    if (reread_valid_q[0] && reread_valid_q[1] && reread_bank_q[0] == reread_bank_q[1] &&
        reread_way_q[0] == reread_way_q[1]) begin
      count -= 1;
    end
    way_reads = 3'(count);
  end

  // Register the count to keep the bank arbiter off the output port
  always_ff @(posedge clk) begin
    if (rst) evt_data_way_reads <= '0;
    else evt_data_way_reads <= way_reads;
  end

endmodule
