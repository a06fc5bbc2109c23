// Load queue ordering status

module flg_lq_order_status
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter type entry_control_t = logic,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // Entries
    input entry_control_t [LQ_ENTRIES-1:0]                 control_q,
    input logic           [LQ_ENTRIES-1:0][KIND_WIDTH-1:0] entry_kind,
    input logic           [LQ_ENTRIES-1:0]                 entry_split,

    // Loads that the filter, the store search and the marks cover
    output logic [LQ_ENTRIES-1:0] filter_entry,
    output logic [LQ_ENTRIES-1:0] filter_split,
    output logic [LQ_ENTRIES-1:0] search_completed,
    output logic [LQ_ENTRIES-1:0] mark_completed,

    // Pipe stages for the marks
    input logic [LOAD_PIPES-1:0] wb_valid,
    // Only the WB and held stages are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0] stage_valid,
    input logic [LOAD_PIPES-1:0][PIPE_SEARCH_STAGES-1:0][LqIndexWidth-1:0] stage_lq_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [LOAD_PIPES-1:0] mark_wb_valid,
    output logic [LOAD_PIPES-1:0][LqIndexWidth-1:0] mark_wb_index,
    output logic [LOAD_PIPES-1:0] mark_wb_wrap,
    output logic [LOAD_PIPES-1:0] mark_first_valid,
    output logic [LOAD_PIPES-1:0] mark_held_valid,

    // Searches that the filter lets through
    input  logic store_search,
    input  logic loss_snoop,
    input  logic loss_search,
    output logic evt_lq_full_search
);

  // Take the WB stage of the store-address search export, ahead of the held split part
  localparam int MarkStage = 2;

  // Filter the searches by the lines of completed loads
  // A load waiting for a hand-over holds its slots as well, because it can complete
  // without another pass.
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      logic handover;
      handover = control_q[i].state == ENTRY_WAIT &&
          control_q[i].wait_for.cause inside {WAIT_MSHR, WAIT_HANDOVER};
      filter_entry[i] = mem_kind_e'(entry_kind[i]) == KIND_LOAD &&
          (control_q[i].state == ENTRY_DONE || handover);
      filter_split[i] = filter_entry[i] && entry_split[i];
    end
  end

  // Count the full searches made for snoops
  always_ff @(posedge clk) begin
    if (rst) evt_lq_full_search <= 1'b0;
    else evt_lq_full_search <= loss_snoop && loss_search;
  end

  // Search younger loads for a resolving store
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      logic plain_load;
      plain_load = mem_kind_e'(entry_kind[i]) == KIND_LOAD;
      search_completed[i] = plain_load && control_q[i].state == ENTRY_DONE && control_q[i].checked &&
          store_search;
    end
  end

  // Mark completed loads whose line leaves the L1
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      mark_completed[i] = mem_kind_e'(entry_kind[i]) == KIND_LOAD &&
          control_q[i].state == ENTRY_DONE && !control_q[i].fault;
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      mark_wb_valid[p] = stage_valid[p][MarkStage] && wb_valid[p];
      mark_wb_index[p] = stage_lq_index[p][MarkStage];
      mark_wb_wrap[p] = control_q[mark_wb_index[p]].wrap;
      mark_first_valid[p] = stage_valid[p][MarkStage] && !wb_valid[p];
      mark_held_valid[p] = stage_valid[p][MarkStage+1];
    end
  end

endmodule
