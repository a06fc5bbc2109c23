// L1 data bank arbitration

module flg_bank_arb
  import flg_pkg::*;
#(
    parameter int L1_WAYS = 8,
    localparam int MacrosPerLane = L1_WAYS / 2,
    localparam int RowWidth = SET_WIDTH + 1,
    localparam int MacroSelWidth = WAY_WIDTH - 1
) (
    input logic clk,
    input logic rst,

    // AG stage requests for the next cycle
    input  logic [LOAD_PIPES-1:0]                 ag_valid,
    input  logic [LOAD_PIPES-1:0][ SET_WIDTH-1:0] ag_set,
    input  logic [LOAD_PIPES-1:0][BANK_WIDTH-1:0] ag_bank,
    input  logic [LOAD_PIPES-1:0]                 ag_tag_grant,
    output logic [LOAD_PIPES-1:0]                 ag_grant,

    // TLB stage loads holding a bank
    input  logic [LOAD_PIPES-1:0]                     tlb_live,
    input  logic [LOAD_PIPES-1:0][     SET_WIDTH-1:0] tlb_set,
    input  logic [LOAD_PIPES-1:0][    BANK_WIDTH-1:0] tlb_bank,
    input  logic [LOAD_PIPES-1:0][LANES_PER_BANK-1:0] tlb_lanes,
    input  logic [LOAD_PIPES-1:0]                     tlb_wants_read,
    input  logic [LOAD_PIPES-1:0][     WAY_WIDTH-1:0] tlb_way,
    input  logic                                      tlb_same_line,
    output logic [LOAD_PIPES-1:0]                     tlb_cancel,
    output logic [LOAD_PIPES-1:0]                     tlb_read,

    // Re-reads after a way mispredict
    input logic [LOAD_PIPES-1:0]                     reread_valid,
    input logic [LOAD_PIPES-1:0][     SET_WIDTH-1:0] reread_set,
    input logic [LOAD_PIPES-1:0][    BANK_WIDTH-1:0] reread_bank,
    input logic [LOAD_PIPES-1:0][     WAY_WIDTH-1:0] reread_way,
    input logic [LOAD_PIPES-1:0][LANES_PER_BANK-1:0] reread_lanes,

    // Merge write slots reserved for this cycle and the next
    input logic                  reserve_now_valid,
    input logic [BANK_WIDTH-1:0] reserve_now_bank,
    input logic                  reserve_next_valid,
    input logic [BANK_WIDTH-1:0] reserve_next_bank,

    // Fill beat write
    input  logic                  fill_valid,
    input  logic [ SET_WIDTH-1:0] fill_set,
    input  logic [ WAY_WIDTH-1:0] fill_way,
    input  logic                  fill_beat,
    input  logic [BEAT_WIDTH-1:0] fill_data,
    input  logic                  fill_urgent,
    output logic                  fill_ready,

    // Line read
    input  logic                 read_valid,
    input  logic                 read_snoop,
    input  logic                 read_urgent,
    input  logic [SET_WIDTH-1:0] read_set,
    input  logic [WAY_WIDTH-1:0] read_way,
    input  logic                 read_beat,
    output logic                 read_ready,

    // Store lane write, let through at an owned place
    input  logic                      write_valid,
    input  logic                      write_owned,
    input  logic [     SET_WIDTH-1:0] write_set,
    input  logic [     WAY_WIDTH-1:0] write_way,
    input  logic [    BANK_WIDTH-1:0] write_bank,
    input  logic [LANES_PER_BANK-1:0] write_lanes,
    input  logic [    WORD_WIDTH-1:0] write_data,
    input  logic                      write_urgent,
    output logic                      write_ready,

    // Merge read, let through at an owned place away from a snoop
    input  logic                  merge_valid,
    input  logic                  merge_allowed,
    input  logic                  merge_held,
    input  logic [ SET_WIDTH-1:0] merge_set,
    input  logic [ WAY_WIDTH-1:0] merge_way,
    input  logic [BANK_WIDTH-1:0] merge_bank,
    input  logic                  merge_urgent,
    output logic                  merge_ready,

    // Data macro ports
    output logic [DATA_BANKS-1:0][LANES_PER_BANK-1:0][MacrosPerLane-1:0] data_ce,
    output logic [DATA_BANKS-1:0][MacrosPerLane-1:0][RowWidth-1:0] data_addr,
    output logic [DATA_BANKS-1:0] data_we,
    output logic [DATA_BANKS-1:0][LANES_PER_BANK-1:0][LANE_WIDTH-1:0] data_wdata,

    // Bank users: load or re-read, store write, fill, merge read, line read
    output logic [DATA_BANKS-1:0][4:0] bank_user
);

  localparam int HalfBanks = DATA_BANKS / 2;

  logic [DATA_BANKS-1:0] reread_mask;
  logic [DATA_BANKS-1:0] reserve_mask;
  logic [DATA_BANKS-1:0] fill_banks;
  logic [DATA_BANKS-1:0] read_banks;
  logic [DATA_BANKS-1:0] write_mask;
  logic [DATA_BANKS-1:0] merge_mask;
  logic [DATA_BANKS-1:0] taken;
  logic [DATA_BANKS-1:0] urgent_taken;
  logic [DATA_BANKS-1:0] load_held;
  logic [DATA_BANKS-1:0] blocked;

  logic write_reserved;
  logic fill_draining;
  logic urgent_lost_q;
  logic pass_open;
  logic pass_next_q;
  logic pass_now_q;
  logic pass_spent_q;
  logic snoop_go;
  logic urgent_fill_go;
  logic urgent_write_go;
  logic urgent_merge_go;
  logic urgent_read_go;
  logic fill_go;
  logic write_go;
  logic merge_go;
  logic read_go;

  function automatic logic [DATA_BANKS-1:0] bank_bit(input logic [BANK_WIDTH-1:0] bank);
    return DATA_BANKS'(1) << bank;
  endfunction

  function automatic logic [DATA_BANKS-1:0] beat_banks(input logic beat);
    return beat ? {{HalfBanks{1'b1}}, {HalfBanks{1'b0}}} : {{HalfBanks{1'b0}}, {HalfBanks{1'b1}}};
  endfunction

  function automatic logic [MacroSelWidth-1:0] macro_of(input logic [WAY_WIDTH-1:0] way);
    return MacroSelWidth'(way >> 1);
  endfunction

  assign fill_banks = beat_banks(fill_beat);
  assign read_banks = beat_banks(read_beat);
  assign write_mask = bank_bit(write_bank);
  assign merge_mask = bank_bit(merge_bank);

  assign write_reserved = write_valid && reserve_now_valid && write_bank == reserve_now_bank;

  // Hold banks for re-reads and reserved merge writes
  // An atomic's merge read reserves a slot that its write does not use, so a reserved bank is
  // held only while the write is offered in it.
  always_comb begin
    reread_mask = '0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (reread_valid[pipe]) reread_mask |= bank_bit(reread_bank[pipe]);
    end
    reserve_mask = write_reserved ? bank_bit(reserve_now_bank) : '0;
  end

  // An urgent fill port holds off merge reads until it empties, apart from the passes below,
  // and every new load from its first lost cycle on, because a merge write or a re-read two
  // cycles on could take the bank of the next queued beat
  assign fill_draining = fill_valid && fill_urgent;

  always_ff @(posedge clk) begin
    if (rst || !fill_valid) urgent_lost_q <= 1'b0;
    else if (fill_urgent && !fill_ready) urgent_lost_q <= 1'b1;
  end

  // Let a merge read of a held line past the urgent port
  // The read takes only a bank that the urgent beat leaves free. Its write slot two cycles
  // later can cost the port one more cycle, so only one pass whose slot is written is allowed
  // until the port empties. An atomic leaves its slot unwritten, so its passes cost nothing.
  assign pass_open = merge_held && !pass_spent_q && !pass_next_q && !pass_now_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      pass_next_q <= 1'b0;
      pass_now_q  <= 1'b0;
    end else begin
      pass_next_q <= merge_valid && merge_ready && fill_draining;
      pass_now_q  <= pass_next_q;
    end
    if (rst || !fill_valid) pass_spent_q <= 1'b0;
    else if (pass_now_q && write_reserved) pass_spent_q <= 1'b1;
  end

  // Grant snoop reads and urgent requests ahead of the load pipes
  always_comb begin
    taken           = reread_mask | reserve_mask;
    snoop_go        = 1'b0;
    urgent_fill_go  = 1'b0;
    urgent_write_go = 1'b0;
    urgent_merge_go = 1'b0;
    urgent_read_go  = 1'b0;

    if (read_valid && read_snoop && (read_banks & taken) == '0) begin
      snoop_go = 1'b1;
      taken |= read_banks;
    end
    if (fill_valid && fill_urgent && (fill_banks & taken) == '0) begin
      urgent_fill_go = 1'b1;
      taken |= fill_banks;
    end
    if (write_valid && write_urgent && !write_reserved && (write_mask & taken) == '0) begin
      urgent_write_go = 1'b1;
      taken |= write_mask;
    end
    if (merge_valid && merge_urgent && (!fill_draining || pass_open) &&
        (merge_mask & taken) == '0) begin
      urgent_merge_go = 1'b1;
      taken |= merge_mask;
    end
    if (read_valid && !read_snoop && read_urgent && (read_banks & taken) == '0) begin
      urgent_read_go = 1'b1;
      taken |= read_banks;
    end
    urgent_taken = taken & ~(reread_mask | reserve_mask);
  end

  // Cancel TLB-stage loads that lost their bank
  // The predicted way and its valid come late from the way predictor's partial-tag compare, so
  // the cancel is built as an OR of terms in which only the last gates see them.
  always_comb begin
    logic [LOAD_PIPES-1:0] bank_lost;
    logic [LOAD_PIPES-1:0] read_lost;
    logic                  same_bank;
    logic                  macro_clash;
    load_held = '0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      bank_lost[pipe] = urgent_taken[tlb_bank[pipe]];
      read_lost[pipe] = reserve_mask[tlb_bank[pipe]];
      for (int other = 0; other < LOAD_PIPES; other++) begin
        read_lost[pipe] |= reread_valid[other] && reread_bank[other] == tlb_bank[pipe] &&
            !(reread_set[other] == tlb_set[pipe] && reread_way[other] == tlb_way[pipe]);
      end
      if (tlb_live[pipe]) load_held |= bank_bit(tlb_bank[pipe]);
    end

    // Let pipe 1 share pipe 0's bank only for the same line. Two lines of one set could
    // both mispredict into the two rows of one macro, and the re-reads cannot wait.
    same_bank = tlb_live[0] && tlb_live[1] && tlb_bank[0] == tlb_bank[1];
    macro_clash = same_bank && tlb_wants_read[0] && macro_of(tlb_way[0]) == macro_of(tlb_way[1]) &&
        tlb_way[0] != tlb_way[1];
    if (same_bank && !tlb_same_line) bank_lost[1] = 1'b1;
    if (macro_clash) read_lost[1] = 1'b1;

    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      tlb_cancel[pipe] = tlb_live[pipe] &&
          (bank_lost[pipe] || tlb_wants_read[pipe] && read_lost[pipe]);
      tlb_read[pipe] = tlb_live[pipe] && tlb_wants_read[pipe] && !bank_lost[pipe] && !read_lost[pipe];
    end
  end

  // Grant the remaining requests where no load stands. A TLB-stage load that reads nothing
  // still holds its bank, because a mispredict would re-read it in the merge write's slot.
  always_comb begin
    logic [DATA_BANKS-1:0] busy;
    busy     = taken | load_held;
    fill_go  = 1'b0;
    write_go = 1'b0;
    merge_go = 1'b0;
    read_go  = 1'b0;
    if (fill_valid && !fill_urgent && (fill_banks & busy) == '0) begin
      fill_go = 1'b1;
      busy |= fill_banks;
    end
    if (write_valid && !write_urgent && !write_reserved && (write_mask & busy) == '0) begin
      write_go = 1'b1;
      busy |= write_mask;
    end
    if (merge_valid && !merge_urgent && !fill_draining && (merge_mask & busy) == '0) begin
      merge_go = 1'b1;
      busy |= merge_mask;
    end
    if (read_valid && !read_snoop && !read_urgent && (read_banks & busy) == '0) begin
      read_go = 1'b1;
    end
  end

  // Gate the store readies by ownership
  // Ownership compares a request with the recorded store places, so it is applied to the
  // readies beside the arbitration instead of ahead of it, to keep that compare off the paths
  // from the store port to the other grants. A request held off keeps its bank for the cycle.
  assign fill_ready  = !rst && (urgent_fill_go || fill_go);
  assign write_ready = !rst && (write_reserved || write_owned && (urgent_write_go || write_go));
  assign merge_ready = !rst && merge_allowed && (urgent_merge_go || merge_go);
  assign read_ready  = !rst && (snoop_go || urgent_read_go || read_go);

  // Keep loads off banks that a waiting urgent request or next cycle's merge write needs
  always_comb begin
    logic granted0;
    blocked = '0;
    if (reserve_next_valid) blocked |= bank_bit(reserve_next_bank);
    if (read_valid && (read_snoop || read_urgent) && !read_ready) blocked |= read_banks;
    if (fill_draining && (urgent_lost_q || !fill_ready)) blocked = '1;
    if (write_valid && write_urgent && !write_reserved && !urgent_write_go) blocked |= write_mask;
    if (merge_valid && merge_urgent && !urgent_merge_go) blocked |= merge_mask;

    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      ag_grant[pipe] = !rst && ag_valid[pipe] && ag_tag_grant[pipe] && !blocked[ag_bank[pipe]];
    end
    granted0 = ag_grant[0];
    if (granted0 && ag_bank[1] == ag_bank[0] && ag_set[1] != ag_set[0]) ag_grant[1] = 1'b0;
  end

  // Drive the macros of each bank from its owner
  always_comb begin
    data_ce    = '0;
    data_addr  = '0;
    data_we    = '0;
    data_wdata = '0;
    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      for (int macro = 0; macro < MacrosPerLane; macro++) begin
        for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
          if (tlb_read[pipe] && tlb_bank[pipe] == BANK_WIDTH'(bank) && macro_of(
                  tlb_way[pipe]
              ) == MacroSelWidth'(macro)) begin
            for (int lane = 0; lane < LANES_PER_BANK; lane++) begin
              if (tlb_lanes[pipe][lane]) data_ce[bank][lane][macro] = 1'b1;
            end
            data_addr[bank][macro] = {tlb_set[pipe], tlb_way[pipe][0]};
          end
          if (reread_valid[pipe] && reread_bank[pipe] == BANK_WIDTH'(bank) && macro_of(
                  reread_way[pipe]
              ) == MacroSelWidth'(macro)) begin
            for (int lane = 0; lane < LANES_PER_BANK; lane++) begin
              if (reread_lanes[pipe][lane]) data_ce[bank][lane][macro] = 1'b1;
            end
            data_addr[bank][macro] = {reread_set[pipe], reread_way[pipe][0]};
          end
        end
        if ((snoop_go || urgent_read_go || read_go) && read_banks[bank] && macro_of(
                read_way
            ) == MacroSelWidth'(macro)) begin
          data_ce[bank][0][macro] = 1'b1;
          data_ce[bank][1][macro] = 1'b1;
          data_addr[bank][macro]  = {read_set, read_way[0]};
        end
        if (merge_ready && merge_mask[bank] && macro_of(merge_way) == MacroSelWidth'(macro)) begin
          data_ce[bank][0][macro] = 1'b1;
          data_ce[bank][1][macro] = 1'b1;
          data_addr[bank][macro]  = {merge_set, merge_way[0]};
        end
        if ((urgent_fill_go || fill_go) && fill_banks[bank] && macro_of(
                fill_way
            ) == MacroSelWidth'(macro)) begin
          data_ce[bank][0][macro] = 1'b1;
          data_ce[bank][1][macro] = 1'b1;
          data_addr[bank][macro]  = {fill_set, fill_way[0]};
        end
        if (write_ready && write_mask[bank] && macro_of(write_way) == MacroSelWidth'(macro)) begin
          for (int lane = 0; lane < LANES_PER_BANK; lane++) begin
            if (write_lanes[lane]) data_ce[bank][lane][macro] = 1'b1;
          end
          data_addr[bank][macro] = {write_set, write_way[0]};
        end
      end
      if ((urgent_fill_go || fill_go) && fill_banks[bank]) begin
        data_we[bank]    = 1'b1;
        data_wdata[bank] = fill_data[(bank%HalfBanks)*WORD_WIDTH+:WORD_WIDTH];
      end
      if (write_ready && write_mask[bank]) begin
        data_we[bank]    = 1'b1;
        data_wdata[bank] = write_data;
      end
    end
  end

  // Report bank users for the checker
  always_comb begin
    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      bank_user[bank][0] = reread_mask[bank];
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (tlb_read[pipe] && tlb_bank[pipe] == BANK_WIDTH'(bank)) bank_user[bank][0] = 1'b1;
      end
      bank_user[bank][1] = write_ready && write_mask[bank];
      bank_user[bank][2] = (urgent_fill_go || fill_go) && fill_banks[bank];
      bank_user[bank][3] = merge_ready && merge_mask[bank];
      bank_user[bank][4] = (snoop_go || urgent_read_go || read_go) && read_banks[bank];
    end
  end

endmodule
