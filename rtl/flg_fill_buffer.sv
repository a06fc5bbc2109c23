// Fill buffer

module flg_fill_buffer
  import flg_pkg::*;
#(
    parameter int unsigned SLOTS = 4
) (
    input logic clk,
    input logic rst,

    // Response channel
    input  logic                         resp_valid,
    output logic                         resp_ready,
    input  logic [RESP_OPCODE_WIDTH-1:0] resp_opcode,
    input  logic [    MSHR_ID_WIDTH-1:0] resp_id,
    input  logic                         resp_beat,
    input  logic [       BEAT_WIDTH-1:0] resp_data,
    input  logic                         resp_error,

    // Beat read for the array write
    input  logic [MSHR_ID_WIDTH-1:0] read_id,
    input  logic                     read_beat,
    output logic [   BEAT_WIDTH-1:0] read_data,

    // Slot release after the last beat is written
    input logic                     release_valid,
    input logic [MSHR_ID_WIDTH-1:0] release_id
);

  localparam int SlotWidth = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  logic [    SLOTS-1:0]                                     slot_valid;
  logic [    SLOTS-1:0][ MSHR_ID_WIDTH-1:0]                 slot_owner;
  logic [    SLOTS-1:0][BEATS_PER_LINE-1:0][BEAT_WIDTH-1:0] slot_data;

  logic                                                     expect_second;
  logic [SlotWidth-1:0]                                     open_slot;

  logic                                                     data_beat;
  logic                                                     accept;
  logic                                                     free_found;
  logic [SlotWidth-1:0]                                     free_slot;
  logic [SlotWidth-1:0]                                     write_slot;
  logic                                                     write_enable;

  // Pick a free slot
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (!slot_valid[i] && !free_found) begin
        free_found = 1'b1;
        free_slot  = SlotWidth'(i);
      end
    end
  end

  // Accept beats
  always_comb begin
    data_beat = (resp_opcode == RESP_DATA_S) || (resp_opcode == RESP_DATA_E) ||
        (resp_opcode == RESP_DATA_M);
    resp_ready = !rst && (expect_second || free_found);
    accept = resp_valid && resp_ready && data_beat;
    write_enable = accept && !resp_error;
    write_slot = resp_beat ? open_slot : free_slot;
  end

  // Track the open message and slot ownership
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_valid <= '0;
      expect_second <= 1'b0;
      open_slot <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (release_valid && slot_valid[i] && (slot_owner[i] == release_id)) begin
          slot_valid[i] <= 1'b0;
        end
      end
      if (accept && !resp_beat) begin
        expect_second <= 1'b1;
        open_slot <= free_slot;
        if (!resp_error) begin
          slot_valid[free_slot] <= 1'b1;
        end
      end else if (accept && resp_beat) begin
        expect_second <= 1'b0;
      end
    end
  end

  // Store beat data
  logic [SLOTS-1:0] slot_write;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) slot_write[i] = write_enable && (write_slot == SlotWidth'(i));
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_write[i]) begin
        if (!resp_beat) begin
          slot_owner[i] <= resp_id;
        end
        slot_data[i][resp_beat] <= resp_data;
      end
    end
  end

  // Read the owner's beat
  always_comb begin
    read_data = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_valid[i] && (slot_owner[i] == read_id)) begin
        read_data = slot_data[i][read_beat];
      end
    end
  end

endmodule
