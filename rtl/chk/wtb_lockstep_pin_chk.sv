// Assertions for the error pin and safe state on a fault-core lockstep mismatch
module wtb_lockstep_pin_chk (
    input logic clk,
    input logic rst_n,
    input logic lockstep_mismatch,
    input logic error_out,
    input logic safe_state
);

  a_safe :
  assert property (@(posedge clk) disable iff (!rst_n) lockstep_mismatch |-> safe_state)
  else $error("ASSERTION FAILED: safe_state low on a fault-core mismatch");

  a_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) lockstep_mismatch |-> $stable(error_out))
  else $error("ASSERTION FAILED: error_out moved after a fault-core mismatch");

endmodule

bind wtb_fault wtb_lockstep_pin_chk u_lockstep_pin_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lockstep_mismatch(lockstep_mismatch),
    .error_out        (error_out),
    .safe_state       (safe_state)
);
