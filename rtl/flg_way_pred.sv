// Way predictor copy with update buffer

module flg_way_pred
  import flg_pkg::*;
#(
    parameter int L1_WAYS = 8,
    parameter int BUFFER_ENTRIES = 16,
    // From this many buffered sets a write or fetch takes the macro ahead of the pipe's read
    parameter int STEAL_ENTRIES = BUFFER_ENTRIES / 2,
    parameter int INSERT_PORTS = 2,
    localparam int RowWidth = L1_WAYS * PARTIAL_TAG_WIDTH
) (
    input logic clk,
    input logic rst,
    input logic enable,

    // AG stage read
    input logic                 read_valid,
    input logic [SET_WIDTH-1:0] read_set,

    // TLB stage compare
    input  logic [        SET_WIDTH-1:0]                        lookup_set,
    input  logic [PARTIAL_TAG_WIDTH-1:0]                        lookup_hash,
    input  logic [          L1_WAYS-1:0]                        lookup_ways,
    output logic                                                predict_valid,
    output logic [        WAY_WIDTH-1:0]                        predict_way,
    output logic [          L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] lookup_row,
    output logic                                                lookup_row_known,

    // Partial tag updates
    input logic [INSERT_PORTS-1:0]                                               insert_valid,
    input logic [INSERT_PORTS-1:0][        SET_WIDTH-1:0]                        insert_set,
    input logic [INSERT_PORTS-1:0][        WAY_WIDTH-1:0]                        insert_way,
    input logic [INSERT_PORTS-1:0][PARTIAL_TAG_WIDTH-1:0]                        insert_hash,
    input logic [INSERT_PORTS-1:0]                                               insert_full,
    input logic [INSERT_PORTS-1:0][          L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] insert_row,

    output logic insert_dropped
);

  typedef struct packed {
    logic [SET_WIDTH-1:0]                      set;
    logic [L1_WAYS-1:0]                        known;
    logic [L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] value;
  } entry_t;

  logic   [        BUFFER_ENTRIES-1:0]                        entry_valid_q;
  logic   [        BUFFER_ENTRIES-1:0]                        entry_valid_next;
  entry_t [        BUFFER_ENTRIES-1:0]                        entry_q;
  entry_t [        BUFFER_ENTRIES-1:0]                        entry_next;
  logic   [        BUFFER_ENTRIES-1:0]                        entry_enable;

  logic                                                       ram_ce;
  logic                                                       ram_we;
  logic   [               SET_WIDTH:0]                        ram_addr;
  logic   [              RowWidth-1:0]                        ram_wdata;
  logic   [              RowWidth-1:0]                        ram_rdata;
  logic   [               L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] ram_row;

  logic                                                       fetched_valid_q;
  logic   [             SET_WIDTH-1:0]                        fetched_set_q;

  logic                                                       work_write;
  logic                                                       work_read;
  logic   [$clog2(BUFFER_ENTRIES)-1:0]                        work_index;
  logic                                                       work_steal;
  logic                                                       take_read;
  logic                                                       ram_fresh;

  assign ram_row   = ram_rdata;

  // The macro's row belongs to the lookup only if the pipe's read of that set ran last cycle
  assign ram_fresh = fetched_valid_q && fetched_set_q == lookup_set;

  // Compare the read row, with buffered updates taking precedence. The macro has no write
  // mask, so an update waits in the buffer until its whole row is known. A set has at most one
  // entry, so the entries are merged with an AND-OR ahead of the macro's answer, and the row
  // read meets a single select. A way that neither the buffer nor a fresh read knows never
  // matches, and a row that is not wholly known is flagged so that it is never trained in.
  always_comb begin
    logic [L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] row;
    logic [L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] buffered_value;
    logic [L1_WAYS-1:0] buffered_known;
    logic [L1_WAYS-1:0] match;
    buffered_value = '0;
    buffered_known = '0;
    for (int index = 0; index < BUFFER_ENTRIES; index++) begin
      if (entry_valid_q[index] && entry_q[index].set == lookup_set) begin
        buffered_known |= entry_q[index].known;
        for (int way = 0; way < L1_WAYS; way++) begin
          if (entry_q[index].known[way]) buffered_value[way] |= entry_q[index].value[way];
        end
      end
    end
    for (int way = 0; way < L1_WAYS; way++) begin
      row[way] = buffered_known[way] ? buffered_value[way] : ram_row[way];
      match[way] = lookup_ways[way] && (buffered_known[way] || ram_fresh) &&
          row[way] == lookup_hash;
    end
    lookup_row       = row;
    lookup_row_known = ram_fresh || &buffered_known;
    predict_valid    = enable && |match;
    predict_way      = '0;
    for (int way = L1_WAYS - 1; way >= 0; way--) begin
      if (match[way]) predict_way = WAY_WIDTH'(way);
    end
  end

  // Write a full row, or else fetch one, in a cycle the pipe leaves free
  // While half the buffer is taken the work goes ahead of the pipe's read, because a pipe
  // that reads in every cycle would otherwise never drain it. The load whose read was taken
  // then finds no fresh row and goes without a prediction.
  always_comb begin
    work_write = 1'b0;
    work_read  = 1'b0;
    work_index = '0;
    for (int index = BUFFER_ENTRIES - 1; index >= 0; index--) begin
      if (entry_valid_q[index] && !(&entry_q[index].known) &&
          !(fetched_valid_q && fetched_set_q == entry_q[index].set)) begin
        work_read  = 1'b1;
        work_index = index[$clog2(BUFFER_ENTRIES)-1:0];
      end
    end
    for (int index = BUFFER_ENTRIES - 1; index >= 0; index--) begin
      if (entry_valid_q[index] && &entry_q[index].known) begin
        work_write = 1'b1;
        work_read  = 1'b0;
        work_index = index[$clog2(BUFFER_ENTRIES)-1:0];
      end
    end
    work_steal = $countones(entry_valid_q) >= STEAL_ENTRIES && (work_write || work_read);
    take_read  = read_valid && !work_steal;
    if (take_read) begin
      work_write = 1'b0;
      work_read  = 1'b0;
    end
  end

  assign ram_ce    = take_read || work_write || work_read;
  assign ram_we    = work_write;
  assign ram_addr  = {1'b0, take_read ? read_set : entry_q[work_index].set};
  assign ram_wdata = entry_q[work_index].value;

  always_ff @(posedge clk) begin
    if (rst) fetched_valid_q <= 1'b0;
    else fetched_valid_q <= ram_ce && !ram_we;
  end

  always_ff @(posedge clk) begin
    if (ram_ce && !ram_we) fetched_set_q <= ram_addr[SET_WIDTH-1:0];
  end

  // Fill unknown ways from a fetch, insert the updates, then retire a written row
  // The inserts see the buffer before this cycle's retire, because the retire waits on the
  // pipe's late read request. A written row that takes an insert stays and is written again.
  always_comb begin
    logic placed;
    logic [BUFFER_ENTRIES-1:0] inserted;
    placed           = 1'b0;
    inserted         = '0;
    entry_valid_next = entry_valid_q;
    entry_next       = entry_q;
    entry_enable     = '0;
    insert_dropped   = 1'b0;

    for (int index = 0; index < BUFFER_ENTRIES; index++) begin
      if (entry_valid_q[index] && fetched_valid_q && fetched_set_q == entry_q[index].set) begin
        for (int way = 0; way < L1_WAYS; way++) begin
          if (!entry_q[index].known[way]) entry_next[index].value[way] = ram_row[way];
        end
        entry_next[index].known = '1;
        entry_enable[index] = 1'b1;
      end
    end

    for (int port = 0; port < INSERT_PORTS; port++) begin
      if (insert_valid[port]) begin
        placed = 1'b0;
        for (int index = 0; index < BUFFER_ENTRIES; index++) begin
          if (!placed && entry_valid_next[index] && entry_next[index].set == insert_set[port]) begin
            for (int way = 0; way < L1_WAYS; way++) begin
              if (insert_way[port] == WAY_WIDTH'(way)) begin
                entry_next[index].known[way] = 1'b1;
                entry_next[index].value[way] = insert_hash[port];
              end
            end
            entry_enable[index] = 1'b1;
            inserted[index] = 1'b1;
            placed = 1'b1;
          end
        end
        for (int index = 0; index < BUFFER_ENTRIES; index++) begin
          if (!placed && !entry_valid_next[index]) begin
            entry_valid_next[index] = 1'b1;
            entry_next[index].set   = insert_set[port];
            for (int way = 0; way < L1_WAYS; way++) begin
              entry_next[index].known[way] = insert_full[port] || insert_way[port] == WAY_WIDTH'(way);
              if (insert_way[port] == WAY_WIDTH'(way))
                entry_next[index].value[way] = insert_hash[port];
              else if (insert_full[port]) entry_next[index].value[way] = insert_row[port][way];
            end
            entry_enable[index] = 1'b1;
            placed = 1'b1;
          end
        end
        if (!placed) insert_dropped = 1'b1;
      end
    end

    if (work_write && !inserted[work_index]) entry_valid_next[work_index] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (rst) entry_valid_q <= '0;
    else entry_valid_q <= entry_valid_next;
  end

  for (genvar index = 0; index < BUFFER_ENTRIES; index++) begin : g_entry
    always_ff @(posedge clk) begin
      if (entry_enable[index]) entry_q[index] <= entry_next[index];
    end
  end

  flg_ram_sp #(
      .DEPTH(2 * L1_SETS),
      .WIDTH(RowWidth)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

endmodule
