// Oscillator stand-in for the failover unit tests: period in ps, stop and restart
module tb_fo_osc (
    input  real  period_ps,
    input  logic run,
    output logic clk
);

  initial begin
    clk = 1'b0;
    forever begin
      if (run) begin
        #(period_ps / 2.0);
        clk = !clk;
      end else begin
        #(period_ps);
      end
    end
  end
endmodule
