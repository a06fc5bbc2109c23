// L1 tag array and port arbitration

module flg_dcache_tags
  import flg_pkg::*;
#(
    parameter int L1_WAYS = 8,
    parameter int WAIT_BOUND = 4,
    localparam int TagCopies = 2,
    localparam int RowWidth = SET_WIDTH - 2,
    localparam int MacroWidth = 46
) (
    input logic clk,
    input logic rst,

    // Load pipes in AG, pipe p reads copy p
    input  logic [LOAD_PIPES-1:0]                load_valid,
    input  logic [LOAD_PIPES-1:0][SET_WIDTH-1:0] load_set,
    output logic [LOAD_PIPES-1:0]                load_grant,

    // Tag write of both copies
    input  logic                 write_valid,
    input  logic [SET_WIDTH-1:0] write_set,
    input  logic [WAY_WIDTH-1:0] write_way,
    input  logic [TAG_WIDTH-1:0] write_tag,
    output logic                 write_grant,

    // Miss-handling probe of both alias sets
    input  logic                 fill_probe_valid,
    input  logic                 fill_probe_snoop,
    input  logic [SET_WIDTH-1:0] fill_probe_set,
    output logic                 fill_probe_grant,

    // Store-buffer probe of both alias sets
    input  logic                 store_probe_valid,
    input  logic                 store_probe_urgent,
    input  logic [SET_WIDTH-1:0] store_probe_set,
    output logic                 store_probe_grant,

    // Victim tag read on copy 1
    input  logic                 victim_valid,
    input  logic [SET_WIDTH-1:0] victim_set,
    output logic                 victim_grant,

    output logic [TAG_SET_BANKS-1:0][TagCopies-1:0][L1_WAYS-1:0][TAG_WIDTH-1:0] rdata
);

  localparam int SetBankWidth = $clog2(TAG_SET_BANKS);
  localparam int CountWidth = $clog2(WAIT_BOUND + 1);

  logic [TAG_SET_BANKS-1:0][   TagCopies-1:0]                               used;
  logic [TAG_SET_BANKS-1:0]                                                 load_wants;
  logic                                                                     claim_valid_q;
  logic [ SetBankWidth-1:0]                                                 claim_bank_q;
  logic [   CountWidth-1:0]                                                 fill_wait_q;
  logic [   CountWidth-1:0]                                                 victim_wait_q;
  logic [   CountWidth-1:0]                                                 store_wait_q;
  logic                                                                     store_late;
  logic                                                                     fill_probe_urgent;
  logic                                                                     victim_urgent;
  logic                                                                     claim_go;
  logic                                                                     fill_probe_go;
  logic                                                                     store_probe_go;
  logic                                                                     victim_go;

  logic [ SetBankWidth-1:0]                                                 write_bank;
  logic [ SetBankWidth-1:0]                                                 fill_bank;
  logic [ SetBankWidth-1:0]                                                 store_bank;
  logic [ SetBankWidth-1:0]                                                 victim_bank;
  logic [   LOAD_PIPES-1:0][SetBankWidth-1:0]                               load_bank;

  logic [TAG_SET_BANKS-1:0][   TagCopies-1:0][ L1_WAYS-1:0]                 ram_ce;
  logic [TAG_SET_BANKS-1:0][   TagCopies-1:0][ L1_WAYS-1:0]                 ram_we;
  logic [TAG_SET_BANKS-1:0][   TagCopies-1:0][RowWidth-1:0]                 ram_addr;
  logic [   MacroWidth-1:0]                                                 ram_wdata;
  logic [TAG_SET_BANKS-1:0][   TagCopies-1:0][ L1_WAYS-1:0][MacroWidth-1:0] ram_rdata;

  assign write_bank  = write_set[SetBankWidth-1:0];
  assign fill_bank   = fill_probe_set[SetBankWidth-1:0];
  assign store_bank  = store_probe_set[SetBankWidth-1:0];
  assign victim_bank = victim_set[SetBankWidth-1:0];
  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_load_bank
    assign load_bank[pipe] = load_set[pipe][SetBankWidth-1:0];
  end

  assign fill_probe_urgent = fill_wait_q == CountWidth'(WAIT_BOUND);
  assign victim_urgent     = victim_wait_q == CountWidth'(WAIT_BOUND);
  assign store_late        = store_probe_urgent || store_wait_q == CountWidth'(WAIT_BOUND);

  always_comb begin
    load_wants = '0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (load_valid[pipe]) load_wants[load_bank[pipe]] = 1'b1;
    end
  end

  // Grant the tag ports in priority order
  always_comb begin
    used           = '0;
    claim_go       = 1'b0;
    write_grant    = 1'b0;
    fill_probe_go  = 1'b0;
    store_probe_go = 1'b0;
    victim_go      = 1'b0;
    load_grant     = '0;

    // Snoop probe that claimed its set-bank last cycle
    if (claim_valid_q) begin
      used[claim_bank_q] = '1;
      claim_go = fill_probe_valid && fill_probe_snoop && fill_bank == claim_bank_q;
    end

    // Fill tag write
    if (write_valid && used[write_bank] == '0) begin
      write_grant = 1'b1;
      used[write_bank] = '1;
    end

    // Probes and victim reads past their bound
    if (fill_probe_valid && !claim_go && fill_probe_urgent && used[fill_bank] == '0) begin
      fill_probe_go   = 1'b1;
      used[fill_bank] = '1;
    end
    if (store_probe_valid && store_late && used[store_bank] == '0) begin
      store_probe_go   = 1'b1;
      used[store_bank] = '1;
    end
    if (victim_valid && victim_urgent && !used[victim_bank][1]) begin
      victim_go = 1'b1;
      used[victim_bank][1] = 1'b1;
    end

    // Load pipes
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (load_valid[pipe] && !used[load_bank[pipe]][pipe]) begin
        load_grant[pipe] = 1'b1;
        used[load_bank[pipe]][pipe] = 1'b1;
      end
    end

    // Probes and victim reads on set-banks no load wants
    if (fill_probe_valid && !claim_go && !fill_probe_go && used[fill_bank] == '0 &&
        !load_wants[fill_bank]) begin
      fill_probe_go   = 1'b1;
      used[fill_bank] = '1;
    end
    if (store_probe_valid && !store_probe_go && used[store_bank] == '0 &&
        !load_wants[store_bank]) begin
      store_probe_go   = 1'b1;
      used[store_bank] = '1;
    end
    if (victim_valid && !victim_go && !used[victim_bank][1] &&
        !(load_valid[1] && load_bank[1] == victim_bank)) begin
      victim_go = 1'b1;
      used[victim_bank][1] = 1'b1;
    end

    if (rst) begin
      write_grant    = 1'b0;
      fill_probe_go  = 1'b0;
      store_probe_go = 1'b0;
      victim_go      = 1'b0;
      load_grant     = '0;
    end
  end

  assign fill_probe_grant  = claim_go || fill_probe_go;
  assign store_probe_grant = store_probe_go;
  assign victim_grant      = victim_go;

  // Claim the set-bank for next cycle when a snoop probe must wait
  always_ff @(posedge clk) begin
    if (rst) claim_valid_q <= 1'b0;
    else claim_valid_q <= fill_probe_valid && fill_probe_snoop && !fill_probe_grant;
  end

  always_ff @(posedge clk) begin
    if (fill_probe_valid && fill_probe_snoop) claim_bank_q <= fill_bank;
  end

  // Count waiting cycles
  always_ff @(posedge clk) begin
    if (rst || !fill_probe_valid || fill_probe_grant) fill_wait_q <= '0;
    else if (!fill_probe_urgent) fill_wait_q <= fill_wait_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst || !victim_valid || victim_grant) victim_wait_q <= '0;
    else if (!victim_urgent) victim_wait_q <= victim_wait_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst || !store_probe_valid || store_probe_grant) store_wait_q <= '0;
    else if (store_wait_q != CountWidth'(WAIT_BOUND)) store_wait_q <= store_wait_q + 1'b1;
  end

  // Drive the macro ports
  always_comb begin
    ram_ce   = '0;
    ram_we   = '0;
    ram_addr = '0;
    for (int bank = 0; bank < TAG_SET_BANKS; bank++) begin
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (load_grant[pipe] && load_bank[pipe] == SetBankWidth'(bank)) begin
          ram_ce[bank][pipe]   = '1;
          ram_addr[bank][pipe] = load_set[pipe][SET_WIDTH-1:2];
        end
      end
      if (victim_go && victim_bank == SetBankWidth'(bank)) begin
        ram_ce[bank][1]   = '1;
        ram_addr[bank][1] = victim_set[SET_WIDTH-1:2];
      end
      if (fill_probe_grant && fill_bank == SetBankWidth'(bank)) begin
        ram_ce[bank]      = '1;
        ram_addr[bank][0] = fill_probe_set[SET_WIDTH-1:2];
        ram_addr[bank][1] = {!fill_probe_set[SET_WIDTH-1], fill_probe_set[SET_WIDTH-2:2]};
      end
      if (store_probe_go && store_bank == SetBankWidth'(bank)) begin
        ram_ce[bank]      = '1;
        ram_addr[bank][0] = store_probe_set[SET_WIDTH-1:2];
        ram_addr[bank][1] = {!store_probe_set[SET_WIDTH-1], store_probe_set[SET_WIDTH-2:2]};
      end
      if (write_grant && write_bank == SetBankWidth'(bank)) begin
        for (int copy = 0; copy < TagCopies; copy++) begin
          ram_addr[bank][copy] = write_set[SET_WIDTH-1:2];
          for (int way = 0; way < L1_WAYS; way++) begin
            if (write_way == WAY_WIDTH'(way)) begin
              ram_ce[bank][copy][way] = 1'b1;
              ram_we[bank][copy][way] = 1'b1;
            end
          end
        end
      end
    end
  end

  assign ram_wdata = {{(MacroWidth - TAG_WIDTH) {1'b0}}, write_tag};

  // One macro per set-bank, copy and way
  for (genvar bank = 0; bank < TAG_SET_BANKS; bank++) begin : g_bank
    for (genvar copy = 0; copy < TagCopies; copy++) begin : g_copy
      for (genvar way = 0; way < L1_WAYS; way++) begin : g_way
        logic unused_pad;

        flg_ram_sp #(
            .DEPTH(L1_SETS / TAG_SET_BANKS),
            .WIDTH(MacroWidth)
        ) u_ram (
            .clk  (clk),
            .ce   (ram_ce[bank][copy][way]),
            .we   (ram_we[bank][copy][way]),
            .addr (ram_addr[bank][copy]),
            .wdata(ram_wdata),
            .rdata(ram_rdata[bank][copy][way])
        );

        assign rdata[bank][copy][way] = ram_rdata[bank][copy][way][TAG_WIDTH-1:0];
        assign unused_pad = ^ram_rdata[bank][copy][way][MacroWidth-1:TAG_WIDTH];
      end
    end
  end

endmodule
