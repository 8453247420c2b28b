// Servo history: one entry per slot with the frequency estimate and the running sum of trims
module wtb_trim_hist
  import wtb_pkg::*;
#(
    parameter int unsigned DEPTH  = TRIM_HIST_DEPTH,
    parameter int unsigned WIDTH  = INC_W,
    parameter int unsigned AGE_W  = $clog2(DEPTH + 1),
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             write,
    input  logic [WIDTH-1:0] trim_in,
    input  logic [WIDTH-1:0] estimate_in,
    input  logic [AGE_W-1:0] back,
    output logic [WIDTH-1:0] estimate_back,
    output logic [WIDTH-1:0] sum_back,
    output logic [WIDTH-1:0] sum_now,
    output logic [AGE_W-1:0] count
);

  localparam int unsigned WRAP_W = ADDR_W + 1;
  localparam logic [ADDR_W-1:0] LAST_INDEX = ADDR_W'(DEPTH - 1);
  localparam logic [AGE_W-1:0] FULL = AGE_W'(DEPTH);

  // Write pointer, fill count and running sum
  //
  // Sums are kept modulo 2^WIDTH. Every difference taken from them is small, so the
  // wrap cancels.
  logic [ADDR_W-1:0] write_q;
  logic [ AGE_W-1:0] count_q;
  logic [ WIDTH-1:0] sum_q;
  logic [ WIDTH-1:0] sum_next;

  assign sum_next = sum_q + trim_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '0;
      count_q <= '0;
      sum_q   <= '0;
    end else if (write) begin
      write_q <= (write_q == LAST_INDEX) ? '0 : write_q + 1'b1;
      sum_q   <= sum_next;
      if (count_q != FULL) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Entry `back` places behind the write pointer (1 is the newest)
  logic [ADDR_W-1:0] read_index;

  assign read_index = (WRAP_W'(back) <= WRAP_W'(write_q)) ?
      ADDR_W'(WRAP_W'(write_q) - WRAP_W'(back)) :
      ADDR_W'(WRAP_W'(write_q) + WRAP_W'(DEPTH) - WRAP_W'(back));

  // Storage, one array per field to stay below 4,096 bits each
  logic [0:0][ADDR_W-1:0] raddr;
  logic [0:0][ WIDTH-1:0] estimate_rdata;
  logic [0:0][ WIDTH-1:0] sum_rdata;

  assign raddr[0] = read_index;

  wtb_regfile #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .READ_PORTS(1),
      .READ_REG  (1'b0),
      .RESET     (1'b0)
  ) u_estimate_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (write),
      .waddr(write_q),
      .wdata(estimate_in),
      .raddr(raddr),
      .rdata(estimate_rdata)
  );

  wtb_regfile #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .READ_PORTS(1),
      .READ_REG  (1'b0),
      .RESET     (1'b0)
  ) u_sum_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (write),
      .waddr(write_q),
      .wdata(sum_next),
      .raddr(raddr),
      .rdata(sum_rdata)
  );

  assign estimate_back = estimate_rdata[0];
  assign sum_back      = sum_rdata[0];
  assign sum_now       = sum_q;
  assign count         = count_q;

endmodule
