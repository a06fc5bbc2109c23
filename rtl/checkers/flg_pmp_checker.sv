// PMP check checker

module flg_pmp_checker
  import flg_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic                   machine_mode,
    input logic [PMP_ENTRIES-1:0] rule_on,
    input logic [PMP_ENTRIES-1:0] rule_read,
    input logic [PMP_ENTRIES-1:0] rule_write,

    input logic check_valid,
    input logic needs_read,
    input logic needs_write,
    input logic allowed,
    input logic fault,
    input logic request,
    input logic fault_reported
);

  // Compare with the rules of the cycle before, in which the pipe made the check
  logic                   machine_mode_q;
  logic [PMP_ENTRIES-1:0] rule_on_q;
  logic [PMP_ENTRIES-1:0] rule_read_q;
  logic [PMP_ENTRIES-1:0] rule_write_q;
  logic                   started_q;

  always_ff @(posedge clk) begin
    started_q      <= !rst;
    machine_mode_q <= machine_mode;
    rule_on_q      <= rule_on;
    rule_read_q    <= rule_read;
    rule_write_q   <= rule_write;
  end

  // Decide without rules by the privilege alone
  a_no_rules :
  assert property (@(posedge clk) disable iff (rst)
      started_q && check_valid && rule_on_q == '0 |-> allowed == machine_mode_q)
  else $error("pmp: access with no rule on not decided by the privilege");

  // Deny S and U when no rule grants the permission
  a_read_needs_rule :
  assert property (@(posedge clk) disable iff (rst)
      started_q && check_valid && !machine_mode_q && needs_read &&
      (rule_on_q & rule_read_q) == '0 |-> !allowed)
  else $error("pmp: read allowed below M with no readable rule");

  a_write_needs_rule :
  assert property (@(posedge clk) disable iff (rst)
      started_q && check_valid && !machine_mode_q && needs_write &&
      (rule_on_q & rule_write_q) == '0 |-> !allowed)
  else $error("pmp: write allowed below M with no writable rule");

  // Send nothing for a denied access and report its fault
  a_no_request :
  assert property (@(posedge clk) disable iff (rst) fault |-> !request)
  else $error("pmp: denied access sent a request");

  a_fault_follows :
  assert property (@(posedge clk) disable iff (rst) check_valid && !allowed |-> fault)
  else $error("pmp: denied access not marked as faulting");

  a_fault_reported :
  assert property (@(posedge clk) disable iff (rst) fault |=> fault_reported)
  else $error("pmp: denied access did not report a fault");

endmodule

bind flg_load_pipe flg_pmp_checker u_pmp_checker (
    .clk(clk),
    .rst(rst),
    .machine_mode(pmp.machine_mode),
    .rule_on(pmp.rule_on),
    .rule_read(pmp.rule_read),
    .rule_write(pmp.rule_write),
    .check_valid(data_open),
    .needs_read(1'b1),
    .needs_write(1'b0),
    .allowed(data_pmp_allowed),
    .fault(data_check_fault),
    .request(miss.lookup_valid),
    .fault_reported(!u_writeback.wb_stage_valid_q ||
                    u_writeback.wb_outcome == flg_pkg::OUTCOME_FAULT)
);

bind flg_sta_pipe flg_pmp_checker u_pmp_checker (
    .clk           (clk),
    .rst           (rst),
    .machine_mode  (pmp.machine_mode),
    .rule_on       (pmp.rule_on),
    .rule_read     (pmp.rule_read),
    .rule_write    (pmp.rule_write),
    .check_valid   (third_valid && !third_op.sfence && !third_op.fault),
    .needs_read    (third_op.reads),
    .needs_write   (1'b1),
    .allowed       (third_pmp_allowed),
    .fault         (third_valid && third_check_fault),
    .request       (1'b0),
    .fault_reported(!fourth_valid || fourth_fault)
);
