// clk_sys side of the ref register window: request toggle, answer wait and timeout
module wtb_ref_access
  import wtb_pkg::*;
#(
    parameter int unsigned TIMEOUT_W = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // access from the APB front
    input  logic                      start,
    input  reg_addr_t                 addr,
    input  logic                      write,
    input  logic      [         31:0] wdata,
    input  logic      [          3:0] strb,
    input  logic      [TIMEOUT_W-1:0] timeout_limit,
    input  logic                      ref_in_reset,
    input  logic                      lost_ref,
    output logic                      busy,
    output logic                      done,
    output logic      [         31:0] rdata,
    output logic                      err,
    output logic                      timeout_event,
    // crossing
    output logic                      req_tgl,
    output reg_addr_t                 req_addr,
    output logic                      req_write,
    output logic      [         31:0] req_wdata,
    output logic      [          3:0] req_strb,
    input  logic                      ack_tgl,
    input  logic      [         31:0] ack_rdata,
    input  logic                      ack_err
);

  // The ref side answers by copying the request parity to its ack. An answer that arrives after
  // a timeout leaves ack != req, so the next access first waits in STALE until the old answer
  // has come in and is dropped, and only then toggles the request again. The request fields
  // change only with the toggle and are taken from the APB inputs, which the requester holds
  // for the whole access. The answer is held for the completing cycle only, because the APB
  // front also shows rdata for window accesses that end at once and never reach clk_ref.
  typedef enum logic [1:0] {
    ST_IDLE,
    ST_STALE,
    ST_WAIT,
    ST_DONE
  } state_e;

  state_e                    state_q;
  logic                      req_q;
  logic                      ack_sync;
  logic      [TIMEOUT_W-1:0] count_q;
  logic      [         31:0] rdata_q;
  logic                      err_q;
  reg_addr_t                 addr_q;
  logic                      write_q;
  logic      [         31:0] wdata_q;
  logic      [          3:0] strb_q;
  logic                      answered;
  logic                      expired;
  logic                      ref_down;
  logic                      issue;

  wtb_sync #(
      .WIDTH(1)
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (ack_tgl),
      .q    (ack_sync)
  );

  assign answered = ack_sync == req_q;
  assign expired = count_q >= timeout_limit;
  assign ref_down = lost_ref || ref_in_reset;
  assign issue = (start && answered && !ref_down) || (state_q == ST_STALE && answered && !expired && !ref_down);

  // Access sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      count_q <= '0;
      rdata_q <= '0;
      err_q   <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          count_q <= '0;
          if (start) begin
            if (ref_down) begin
              err_q   <= 1'b1;
              rdata_q <= '0;
              state_q <= ST_DONE;
            end else begin
              state_q <= answered ? ST_WAIT : ST_STALE;
            end
          end
        end
        ST_STALE, ST_WAIT: begin
          count_q <= count_q + 1'b1;
          if (ref_down || expired) begin
            err_q   <= 1'b1;
            rdata_q <= '0;
            state_q <= ST_DONE;
          end else if (state_q == ST_STALE) begin
            if (answered) begin
              state_q <= ST_WAIT;
            end
          end else if (answered) begin
            err_q   <= ack_err;
            rdata_q <= ack_rdata;
            state_q <= ST_DONE;
          end
        end
        ST_DONE: begin
          state_q <= ST_IDLE;
          rdata_q <= '0;
          err_q   <= 1'b0;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Request toggle and held request fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q   <= 1'b0;
      addr_q  <= '0;
      write_q <= 1'b0;
      wdata_q <= '0;
      strb_q  <= '0;
    end else if (ref_in_reset) begin
      req_q <= 1'b0;
    end else if (issue) begin
      req_q   <= ~req_q;
      addr_q  <= addr;
      write_q <= write;
      wdata_q <= wdata;
      strb_q  <= strb;
    end
  end

  assign busy = state_q != ST_IDLE;
  assign done = state_q == ST_DONE;
  assign rdata = rdata_q;
  assign err = err_q;
  assign timeout_event = (state_q == ST_STALE || state_q == ST_WAIT) && expired && !ref_down;
  assign req_tgl = req_q;
  assign req_addr = addr_q;
  assign req_write = write_q;
  assign req_wdata = wdata_q;
  assign req_strb = strb_q;

endmodule
