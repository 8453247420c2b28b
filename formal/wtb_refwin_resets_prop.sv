// Proof harness of the ref-window crossing over repeated resets of either domain and stalls of
// either clock. Like the event crossing proof, it runs on the proof's step clock, which only
// the Yosys reader takes, so the crossing sits one level down in its own wrapper. Clocks and
// reset pins follow the rules of wtb_prop_clocks.
module wtb_refwin_resets_prop #(
    parameter SYS_EDGES_MIN = 0,
    parameter DATA_CHECKS = 1
) (
    input        clk_sys_in,
    input        clk_ref_in,
    input        rst_sys_pin_in,
    input        rst_ref_pin_in,
    input        start,
    input [ 1:0] place,
    input        write,
    input        data,
    input [ 3:0] strb,
    input        lost_ref,
    input        status
);

  localparam TIMEOUT_W = 3;

  (* anyconst *) reg [TIMEOUT_W-1:0] timeout_limit;

  // Accesses go to REF_SCRATCH, LOG_RETIRE, XC_OFFSET_LO (a read with a side effect) and an
  // unmapped offset. The data and status words carry one free bit, because every bit of the
  // answer path has the same logic, and the full words made pdr run for more than 25 minutes.
  wire [11:0] addr = place == 2'd0 ? 12'hAF0 : place == 2'd1 ? 12'hA1C :
      place == 2'd2 ? 12'hA60 : 12'hA34;
  wire [31:0] wdata = {31'd0, data};
  wire [31:0] stat_word = {31'd0, status};

  wire clk_sys;
  wire clk_ref;
  wire rst_sys_pin_n;
  wire rst_ref_pin_n;
  wire sys_rise;
  wire ref_rise;

  wtb_prop_clocks #(
      .SYS_EDGES_MIN(SYS_EDGES_MIN)
  ) u_clocks (
      .clk_sys_in    (clk_sys_in),
      .clk_ref_in    (clk_ref_in),
      .rst_sys_pin_in(rst_sys_pin_in),
      .rst_ref_pin_in(rst_ref_pin_in),
      .clk_sys       (clk_sys),
      .clk_ref       (clk_ref),
      .rst_sys_pin_n (rst_sys_pin_n),
      .rst_ref_pin_n (rst_ref_pin_n),
      .sys_rise      (sys_rise),
      .ref_rise      (ref_rise)
  );

  wire        rst_sys_n;
  wire        rst_ref_n;
  wire        busy;
  wire        done;
  wire [31:0] rdata;
  wire        err;
  wire        issue;
  wire        waiting;
  wire        serve;
  wire        write_ok;
  wire [31:0] read_data;
  wire        read_err;
  wire        write_err;
  wire [11:0] req_addr;
  wire        req_write;
  wire [31:0] req_wdata;
  wire [ 3:0] req_strb;

  wtb_refwin_crossing u_crossing (
      .clk_sys      (clk_sys),
      .clk_ref      (clk_ref),
      .rst_sys_pin_n(rst_sys_pin_n),
      .rst_ref_pin_n(rst_ref_pin_n),
      .start        (start),
      .addr         (addr),
      .write        (write),
      .wdata        (wdata),
      .strb         (strb),
      .timeout_limit(timeout_limit),
      .lost_ref     (lost_ref),
      .stat_word    (stat_word),
      .rst_sys_n    (rst_sys_n),
      .rst_ref_n    (rst_ref_n),
      .busy         (busy),
      .done         (done),
      .rdata        (rdata),
      .err          (err),
      .issue        (issue),
      .waiting      (waiting),
      .serve        (serve),
      .write_ok     (write_ok),
      .read_data    (read_data),
      .read_err     (read_err),
      .write_err    (write_err),
      .req_addr     (req_addr),
      .req_write    (req_write),
      .req_wdata    (req_wdata),
      .req_strb     (req_strb)
  );

  // APB front
  //
  // An access starts only while the unit is idle, and its fields hold until it ends.
  reg [48:0] held_q = 49'd0;
  wire [48:0] fields = {addr, write, wdata, strb};

  always @($global_clock) begin
    if (sys_rise && start) held_q <= fields;
  end

  always @* begin
    if (start) assume (!busy);
    if (busy) assume (fields == held_q);
  end

  // Edges of this step, each taking the values of this step
  wire sys_edge  = sys_rise && rst_sys_n;
  wire sys_reset = sys_rise && !rst_sys_n;
  wire issue_now = sys_edge && issue;
  wire done_now  = sys_edge && done;
  wire serve_now = ref_rise && rst_ref_n && serve;

  // The request last issued, its fields, whether clk_ref served it and what it answered,
  // and whether a clk_ref reset began after its issue. A clk_sys reset counts as the issue of
  // the zero fields it leaves in the request registers.
  reg [48:0] sent_q = 49'd0;
  reg        sent_valid_q = 1'b0;
  reg        served_q = 1'b0;
  reg        dead_q = 1'b0;
  reg        rst_ref_n_q = 1'b0;
  reg [31:0] answer_data_q = 32'd0;
  reg        answer_err_q = 1'b0;

  always @($global_clock) begin
    if (sys_reset) begin
      sent_q       <= 49'd0;
      sent_valid_q <= 1'b1;
      served_q     <= 1'b0;
    end else if (issue_now) begin
      sent_q       <= fields;
      sent_valid_q <= 1'b1;
      served_q     <= 1'b0;
    end else if (serve_now) begin
      served_q <= 1'b1;
    end
    if (serve_now) begin
      answer_data_q <= req_write ? 32'd0 : read_data;
      answer_err_q  <= req_write ? write_err : read_err;
    end
    rst_ref_n_q <= rst_ref_n;
    if (sys_reset || issue_now) dead_q <= 1'b0;
    else if (rst_ref_n_q && !rst_ref_n) dead_q <= 1'b1;
  end

  // The APB access, whether it issued a request and how many wait states it has had
  reg       open_q = 1'b0;
  reg       own_q = 1'b0;
  reg [3:0] waits_q = 4'd0;
  wire [3:0] waits_max = timeout_limit == 0 ? 4'd1 : {1'b0, timeout_limit};

  always @($global_clock) begin
    if (sys_reset) begin
      open_q  <= 1'b0;
      own_q   <= 1'b0;
      waits_q <= 4'd0;
    end else if (sys_edge) begin
      if (start) open_q <= 1'b1;
      else if (done) open_q <= 1'b0;
      if (start) own_q <= issue;
      else if (issue) own_q <= 1'b1;
      if (start || waiting) waits_q <= waits_q + 4'd1;
      else waits_q <= 4'd0;
    end
  end

  // Properties, each one expression per step
  always @* begin
    // clk_ref serves a request at most once, with its own fields, and never a dead one
    if (serve_now) assert (sent_valid_q && !served_q);
    if (serve_now) assert (!dead_q);
    if (DATA_CHECKS && serve_now) assert ({req_addr, req_write, req_wdata, req_strb} == sent_q);

    // an access ends once, and OKAY only with the answer clk_ref gave to its own request
    if (done_now) assert (open_q);
    if (done_now && !err) assert (own_q && served_q);
    if (DATA_CHECKS && done_now && !err) assert (rdata == answer_data_q && !answer_err_q);
    if (done_now && err) assert (rdata == 32'd0);

    // an access ends within its wait states
    assert (waits_q <= waits_max);
  end

endmodule
