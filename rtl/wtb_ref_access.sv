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
    output logic                      timed_out,
    // crossing
    output logic                      req_tgl,
    output logic                      req_live,
    output reg_addr_t                 req_addr,
    output logic                      req_write,
    output logic      [         31:0] req_wdata,
    output logic      [          3:0] req_strb,
    input  logic                      ack_tgl,
    input  logic                      ack_live,
    input  logic      [         31:0] ack_rdata,
    input  logic                      ack_err
);

  // The request is a code of a toggle and a live bit, and the ref side answers by copying the code
  // it took. clk_ref serves a code only when it follows a live one, so it serves toggle flips.
  // A sys reset drops the code to zero, and once clk_ref has answered the zero we raise the live
  // bit without an access. The zero answer can be older than our reset, with an abandoned
  // request still crossing behind it, and only a code that clk_ref never serves is safe to send
  // on such an answer. The answer synchronizer restarts from a code that no request has, so
  // every access waits for that raise to be answered.
  // A request is not withdrawn when clk_ref resets. clk_ref keeps taking codes through its
  // reset and answers every live code it takes there with an error, without serving it, because
  // such a code can be older than the reset and we may have been stopped over the whole reset.
  // Outside a sys reset the code changes only after the previous one has been answered, so an
  // old answer never matches a newer code. A reset changes both bits of a code at once, so an
  // answer counts only when sampled twice.
  // An answer that arrives after a timeout leaves ack != req, so the next access first waits in
  // STALE until the old answer has come in and is dropped, and only then issues again. The
  // request fields change only with an issue and are taken from the APB inputs, which the
  // requester holds for the whole access. Their reset to zero is kept on purpose, because offset
  // zero lies outside the window, so a request still crossing at a sys reset can only be served
  // as an error without effect. The answer is held for the completing cycle only, because the
  // APB front also shows rdata for window accesses that end at once and never reach clk_ref.
  typedef enum logic [1:0] {
    ST_IDLE,
    ST_STALE,
    ST_WAIT,
    ST_DONE
  } state_e;

  typedef struct packed {
    logic toggle;
    logic live;
  } code_t;

  state_e                    state_q;
  code_t                     req_q;
  code_t                     ack_code;
  code_t                     ack_code_sync;
  logic                      ack_stable;
  logic      [TIMEOUT_W-1:0] count_q;
  logic      [TIMEOUT_W-1:0] last_count_q;
  logic      [         31:0] rdata_q;
  logic                      err_q;
  reg_addr_t                 addr_q;
  logic                      write_q;
  logic      [         31:0] wdata_q;
  logic      [          3:0] strb_q;
  logic                      answered;
  logic                      ready;
  logic                      arm;
  logic                      expired;
  logic                      ref_down;
  logic                      issue;
  logic                      timeout_event;

  assign ack_code = '{toggle: ack_tgl, live: ack_live};

  localparam code_t ACK_UNKNOWN = '{toggle: 1'b1, live: 1'b0};

  wtb_code_sync #(
      .WIDTH      ($bits(code_t)),
      .RESET_VALUE(ACK_UNKNOWN)
  ) u_ack_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .d     (ack_code),
      .q     (ack_code_sync),
      .stable(ack_stable)
  );

  assign answered = ack_stable && ack_code_sync == req_q;
  assign ready    = answered && req_q.live;
  assign arm      = answered && !req_q.live;

  // count_q holds the cycles since the access phase began, and the access ends in the cycle
  // after the count reaches REF_TIMEOUT - 1. The limit is taken a cycle ahead with that one
  // subtracted, so the decision stays one compare of two registers. REF_TIMEOUT only changes
  // in a write, which ends at least a cycle before the next access phase.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_count_q <= '0;
    end else if (timeout_limit == '0) begin
      last_count_q <= '0;
    end else begin
      last_count_q <= timeout_limit - 1'b1;
    end
  end

  assign expired = count_q >= last_count_q;
  assign ref_down = lost_ref || ref_in_reset;
  assign issue = (start || state_q == ST_STALE) && ready && !expired && !ref_down;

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
            count_q <= TIMEOUT_W'(1);
            if (ref_down || expired) begin
              err_q   <= 1'b1;
              rdata_q <= '0;
              state_q <= ST_DONE;
            end else begin
              state_q <= ready ? ST_WAIT : ST_STALE;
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
            if (ready) begin
              state_q <= ST_WAIT;
            end
          end else if (answered) begin
            err_q   <= ack_err;
            rdata_q <= ack_err ? '0 : ack_rdata;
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

  // Request code and held request fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q   <= '0;
      addr_q  <= '0;
      write_q <= 1'b0;
      wdata_q <= '0;
      strb_q  <= '0;
    end else if (arm) begin
      req_q.live <= 1'b1;
    end else if (issue) begin
      req_q.toggle <= !req_q.toggle;
      addr_q <= addr;
      write_q <= write;
      wdata_q <= wdata;
      strb_q <= strb;
    end
  end

  assign busy = state_q != ST_IDLE;
  assign done = state_q == ST_DONE;
  assign rdata = rdata_q;
  assign err = err_q;
  assign timeout_event = (state_q == ST_STALE || state_q == ST_WAIT) && expired && !ref_down;
  assign timed_out = timeout_event || (state_q == ST_IDLE && start && expired && !ref_down);
  assign req_tgl = req_q.toggle;
  assign req_live = req_q.live;
  assign req_addr = addr_q;
  assign req_write = write_q;
  assign req_wdata = wdata_q;
  assign req_strb = strb_q;

endmodule
