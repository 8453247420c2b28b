// Commit, rollback and LKG sequencing of the clk_sys configuration sets
module wtb_commit_ctrl
  import wtb_pkg::*;
#(
    parameter int unsigned TIMEOUT_W = 16
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // software side
    input  logic                           commit_start,
    input  logic                           commit_refuse,
    input  commit_status_e                 refuse_code,
    input  logic           [TIMEOUT_W-1:0] timeout_limit,
    // observed ticks
    input  logic                           tick,
    input  logic                           tick_load_gen,
    input  logic                           tick_cfg_load,
    input  logic                           tick_lkg_load,
    input  logic                           tick_lkg_update,
    input  logic                           ref_in_reset,
    input  logic                           ref_stalled,
    // set control
    output logic                           active_we,
    output logic                           active_from_lkg,
    output logic                           lkg_we,
    output logic                           load_pulse,
    output logic                           commit_tgl,
    output logic                           load_ack,
    // status
    output logic                           pending,
    output logic                           applied_by_timeout,
    output commit_status_e                 status_code,
    output logic                           timeout_event,
    output logic                           rollback_event
);

  // A commit waits for the slot tick whose bundle carries cfg_load. The toggle is driven as the
  // parity clk_ref has consumed XOR pending, and the consumed parity is forced to 0 during a
  // ref-only reset, so a ref side that restarts from 0 still sees an outstanding commit.
  // A timeout applies the shadow set here but keeps the commit pending (shadow frozen, toggle
  // held) until clk_ref has loaded the same set and says so with cfg_load. Un-toggling instead
  // would race with a clk_ref that restarts just as the timeout fires.
  // The bundle keeps the kind of the last announced load with a generation bit, so a load whose
  // tick was missed in a stall is applied at the next observed tick. The applied generation goes
  // back to clk_ref, which announces nothing new before it sees it.
  logic                           pending_q;
  logic                           consumed_q;
  logic                           tgl_q;
  logic           [TIMEOUT_W-1:0] timeout_count_q;
  logic                           by_timeout_q;
  logic                           applied_q;
  logic                           load_q;
  commit_status_e                 code_q;

  logic                           applied_gen_q;
  logic                           load_seen;
  logic                           cfg_load_seen;
  logic                           lkg_load_seen;
  logic                           lkg_update_seen;
  logic                           ref_down;
  logic                           timeout_hit;
  logic                           pending_next;
  logic                           consumed_next;

  assign load_seen = tick && tick_load_gen != applied_gen_q;
  assign cfg_load_seen = load_seen && tick_cfg_load && pending_q;
  assign lkg_load_seen = load_seen && tick_lkg_load;
  assign lkg_update_seen = load_seen && tick_lkg_update;
  assign ref_down = ref_stalled || ref_in_reset;

  // A rollback in the same cycle wins, and the timeout fires one cycle later. The commit's own
  // load in the same cycle completes it, so no timeout fires then.
  assign timeout_hit = pending_q && !applied_q && ref_down && !lkg_load_seen && !cfg_load_seen &&
      (timeout_count_q >= timeout_limit);

  always_comb begin
    pending_next = pending_q;
    if (commit_start) begin
      pending_next = 1'b1;
    end else if (cfg_load_seen) begin
      pending_next = 1'b0;
    end
  end

  always_comb begin
    consumed_next = consumed_q;
    if (ref_in_reset) begin
      consumed_next = 1'b0;
    end else if (cfg_load_seen) begin
      consumed_next = tgl_q;
    end
  end

  // Sequencing state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q     <= 1'b0;
      consumed_q    <= 1'b0;
      tgl_q         <= 1'b0;
      applied_gen_q <= 1'b0;
    end else begin
      pending_q  <= pending_next;
      consumed_q <= consumed_next;
      tgl_q      <= consumed_next ^ pending_next;
      if (load_seen) begin
        applied_gen_q <= tick_load_gen;
      end
    end
  end

  // Timeout while clk_ref is lost or in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_count_q <= '0;
    end else if (!pending_q || applied_q || !ref_down || timeout_hit) begin
      timeout_count_q <= '0;
    end else if (timeout_count_q != '1) begin
      timeout_count_q <= timeout_count_q + 1'b1;
    end
  end

  // Status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_q       <= CS_OK;
      by_timeout_q <= 1'b0;
      applied_q    <= 1'b0;
      load_q       <= 1'b0;
    end else begin
      // The code stays CS_PENDING (or CS_BUSY after a refused second commit) until clk_ref loads
      // the commit, also across a timeout apply and a rollback of the previous set.
      if (commit_refuse) begin
        code_q <= refuse_code;
      end else if (commit_start) begin
        code_q <= CS_PENDING;
      end else if (cfg_load_seen) begin
        code_q <= CS_OK;
      end else if (lkg_load_seen && !pending_q) begin
        code_q <= CS_ROLLED_BACK;
      end

      if (commit_start) begin
        by_timeout_q <= 1'b0;
      end else if (timeout_hit) begin
        by_timeout_q <= 1'b1;
      end

      if (timeout_hit) begin
        applied_q <= 1'b1;
      end else if (cfg_load_seen || commit_start) begin
        applied_q <= 1'b0;
      end

      load_q <= active_we;
    end
  end

  assign active_we = cfg_load_seen || lkg_load_seen || timeout_hit;
  assign active_from_lkg = lkg_load_seen;
  assign lkg_we = lkg_update_seen;
  assign load_pulse = load_q;
  assign commit_tgl = tgl_q;
  assign load_ack = applied_gen_q;
  assign pending = pending_q;
  assign applied_by_timeout = by_timeout_q;
  assign status_code = code_q;
  assign timeout_event = timeout_hit;
  assign rollback_event = lkg_load_seen;

endmodule
