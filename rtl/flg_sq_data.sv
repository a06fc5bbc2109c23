// Store queue data

module flg_sq_data
  import flg_pkg::*;
#(
    parameter  int SQ_ENTRIES   = 48,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES)
) (
    input logic clk,

    // Store-data issue and its entry
    input logic                    std_fire,
    input logic [SqIndexWidth-1:0] std_issue_sq_index,
    input logic [  WORD_WIDTH-1:0] std_issue_data,
    input logic [  KIND_WIDTH-1:0] std_kind,
    input logic                    std_addr_valid,
    input logic                    std_fault,
    input logic                    std_entry_split,
    input logic [             2:0] std_entry_offset,

    // Resolving address
    input logic                    resolve_valid,
    input logic [SqIndexWidth-1:0] resolve_index,
    input logic                    resolve_second,
    input logic                    resolve_sfence,
    input logic                    resolve_fault,
    input logic                    resolve_split,
    input logic [             2:0] resolve_offset,

    input logic [SQ_ENTRIES-1:0] entry_data_valid,

    // Read ports
    input  logic [SqIndexWidth-1:0] head_index,
    output logic [  WORD_WIDTH-1:0] head_data,
    input  logic [SqIndexWidth-1:0] atomic_index,
    output logic                    atomic_data_valid,
    output logic [  WORD_WIDTH-1:0] atomic_data,

    output logic [SQ_ENTRIES-1:0][WORD_WIDTH-1:0] entry_data
);

  function automatic logic [WORD_WIDTH-1:0] rotate_bytes(input logic [WORD_WIDTH-1:0] data,
                                                         input logic [2:0] offset);
    return (data << {offset, 3'b000}) | (data >> {~offset + 3'd1, 3'b000});
  endfunction

  logic [SqIndexWidth-1:0] std_index;

  assign std_index = std_issue_sq_index;

  // Read the data each port needs
  assign head_data = entry_data[head_index];
  assign atomic_data_valid = entry_data_valid[atomic_index];
  assign atomic_data = entry_data[atomic_index];

  // Align store data to its bytes once the address is known
  // A split store's data is rotated instead, which puts the bytes of both parts in place within
  // their own words, so forwarding and the store buffer push read one word for either part.
  logic                  std_with_resolve;
  logic                  std_aligned;
  logic                  std_split;
  logic [           2:0] std_offset;
  logic [WORD_WIDTH-1:0] std_value;
  logic [WORD_WIDTH-1:0] resolve_data;
  logic [WORD_WIDTH-1:0] resolve_value;

  assign std_with_resolve = resolve_valid && !resolve_fault && !resolve_sfence &&
      !resolve_second && resolve_index == std_index;
  assign std_aligned = std_kind != KIND_SFENCE &&
      ((std_addr_valid && !std_fault) || std_with_resolve);
  assign std_split = std_with_resolve ? resolve_split : std_entry_split;
  assign std_offset = std_with_resolve ? resolve_offset : std_entry_offset;

  // Shift only the resolving entry, because at most one entry resolves in a cycle
  assign resolve_data = entry_data[resolve_index];

  always_comb begin
    if (!std_aligned) std_value = std_issue_data;
    else if (std_split) std_value = rotate_bytes(std_issue_data, std_offset);
    else std_value = std_issue_data << {std_offset, 3'b000};

    // Shift data that came before its address into its bytes
    if (resolve_split) resolve_value = rotate_bytes(resolve_data, resolve_offset);
    else resolve_value = resolve_data << {resolve_offset, 3'b000};
  end

  // Decode the per-entry write enables, so an idle entry's data never loads
  logic [SQ_ENTRIES-1:0] std_enable;
  logic [SQ_ENTRIES-1:0] resolve_enable;
  logic [SQ_ENTRIES-1:0] data_enable;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      std_enable[entry] = std_fire && std_index == SqIndexWidth'(entry);
      resolve_enable[entry] = resolve_valid && !resolve_second &&
          resolve_index == SqIndexWidth'(entry);
      data_enable[entry] = std_enable[entry] || (resolve_enable[entry] &&
          entry_data_valid[entry] && !resolve_sfence && !resolve_fault);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++)
    if (data_enable[entry]) entry_data[entry] <= std_enable[entry] ? std_value : resolve_value;
  end

endmodule
