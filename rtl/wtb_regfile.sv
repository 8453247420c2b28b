// Flop array with one write port and one or two read ports
module wtb_regfile #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned READ_PORTS = 1,
    parameter bit READ_REG = 1'b0,
    parameter bit RESET = 1'b0,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              we,
    input  logic [    ADDR_W-1:0]             waddr,
    input  logic [     WIDTH-1:0]             wdata,
    input  logic [READ_PORTS-1:0][ADDR_W-1:0] raddr,
    output logic [READ_PORTS-1:0][ WIDTH-1:0] rdata
);

  // With READ_REG the data of raddr appears one cycle later. Without RESET the array
  // holds data only, and its users must not read an entry before writing it.
  logic [WIDTH-1:0] mem_q[DEPTH];

  // Write port
  if (RESET) begin : g_mem_reset
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int unsigned i = 0; i < DEPTH; i++) begin
          mem_q[i] <= '0;
        end
      end else if (we) begin
        mem_q[waddr] <= wdata;
      end
    end
  end else begin : g_mem_plain
    logic unused_reset;
    assign unused_reset = rst_n;

    always_ff @(posedge clk) begin
      if (we) begin
        mem_q[waddr] <= wdata;
      end
    end
  end

  // Read ports
  for (genvar port = 0; port < READ_PORTS; port++) begin : g_read
    logic [WIDTH-1:0] read_data;

    // An address past the last entry of a depth that is no power of two reads zero
    assign read_data = ({1'b0, raddr[port]} < (ADDR_W + 1)'(DEPTH)) ? mem_q[raddr[port]] : '0;

    if (READ_REG && RESET) begin : g_reg_reset
      logic [WIDTH-1:0] read_q;
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          read_q <= '0;
        end else begin
          read_q <= read_data;
        end
      end
      assign rdata[port] = read_q;
    end else if (READ_REG) begin : g_reg_plain
      logic [WIDTH-1:0] read_q;
      always_ff @(posedge clk) begin
        read_q <= read_data;
      end
      assign rdata[port] = read_q;
    end else begin : g_comb
      assign rdata[port] = read_data;
    end
  end

endmodule
