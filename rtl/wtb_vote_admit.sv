// Admission of the network source to the vote
// A load that enables the network input starts qualify, and a run of calm network evaluations as
// long as the slow window admits the source. A network event sends qualify and admitted back to
// the start of qualify, and a confirmed network outlier excludes the source until a re-arm or a
// fall and rise of net_valid. After a clk_ref reset or stall the state comes back from clk_sys.
module wtb_vote_admit
  import wtb_pkg::*;
#(
    parameter int unsigned COUNT_W = 7,
    localparam logic [1:0] RELOAD_SETTLE_EVALS = 2'd2
) (
    input  logic                        clk,
    input  logic                        rst_n,
           wtb_cfg_if.dst               cfg,
    input  logic                        set_reload,
    input  net_state_e                  net_state_kept,
    // clk_net levels
    input  logic                        net_valid,
    input  logic                        clk_net_lost,
    input  logic                        clk_net_in_reset,
    // network checks
    input  logic                        eval,
    input  logic                        slot_counted,
    input  logic                        sample_missing,
    input  logic                        over_on,
    input  logic                        outlier,
    input  logic          [COUNT_W-1:0] window_slots,
    output net_state_e                  state,
    output logic                        restart,
    output logic                        lost,
    output logic                        net_blame,
    output logic                        vote_valid
);

  net_state_e               state_q;
  net_state_e               state_next;
  net_state_e               reload_state;
  logic       [COUNT_W-1:0] calm_count_q;
  logic                     missing_q;
  logic                     low_seen_q;
  logic                     restart_q;
  logic                     restart_next;
  logic                     vote_valid_q;
  logic                     net_event;
  logic                     calm_eval;
  logic                     admit_due;
  logic                     rearm;
  logic       [        1:0] settle_q;
  logic                     settling;

  // Network events. The clk_ref reset or stall behind a reload drops the boundary samples and
  // can stop the activity code for a sample, so for two evaluations after the reload neither
  // counts as an event, to keep an admitted source admitted through it.
  assign settling  = settle_q != '0;
  assign net_event = clk_net_in_reset || !net_valid || missing_q || (!settling && clk_net_lost);
  assign lost = (state_q != NET_OFF) && net_event;

  // The checks do not evaluate while off, so a missing sample seen before a disable is
  // dropped there rather than raising fault 28 at the next enable
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      missing_q <= 1'b0;
    end else if (state_q == NET_OFF) begin
      missing_q <= 1'b0;
    end else if (eval) begin
      missing_q <= sample_missing && !settling;
    end
  end

  // State after a reload of the active set
  always_comb begin
    reload_state = net_state_kept;
    if (!cfg.active.net_enable) begin
      reload_state = NET_OFF;
    end else if (net_state_kept == NET_OFF) begin
      reload_state = NET_QUALIFY;
    end
  end

  // Next state
  assign calm_eval = eval && slot_counted && !over_on;
  assign admit_due = (calm_count_q + 1'b1) >= window_slots;
  assign rearm = (cfg.load && cfg.active.net_rearm) || (low_seen_q && net_valid);

  always_comb begin
    state_next = state_q;
    if (set_reload) begin
      state_next = reload_state;
    end else if (!cfg.active.net_enable) begin
      state_next = NET_OFF;
    end else begin
      case (state_q)
        NET_OFF: begin
          if (cfg.load) state_next = NET_QUALIFY;
        end
        NET_QUALIFY: begin
          if (!net_event && calm_eval && admit_due) state_next = NET_ADMITTED;
        end
        NET_ADMITTED: begin
          if (outlier) begin
            state_next = NET_EXCLUDED;
          end else if (net_event) begin
            state_next = NET_QUALIFY;
          end
        end
        default: begin
          if (rearm) state_next = NET_QUALIFY;
        end
      endcase
    end
  end

  // The histories restart on every entry to qualify and while an event lasts there
  assign restart_next = (state_next == NET_QUALIFY) &&
      ((state_q != NET_QUALIFY) || set_reload || net_event);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= NET_OFF;
      restart_q    <= 1'b0;
      calm_count_q <= '0;
      low_seen_q   <= 1'b0;
      vote_valid_q <= 1'b0;
      settle_q     <= '0;
    end else begin
      state_q   <= state_next;
      restart_q <= restart_next;

      if ((state_next != NET_QUALIFY) || restart_next || (eval && over_on)) begin
        calm_count_q <= '0;
      end else if (calm_eval) begin
        calm_count_q <= calm_count_q + 1'b1;
      end

      if (state_q != NET_EXCLUDED) begin
        low_seen_q <= 1'b0;
      end else if (!net_valid) begin
        low_seen_q <= 1'b1;
      end

      if (set_reload) begin
        vote_valid_q <= 1'b1;
      end

      if (set_reload) begin
        settle_q <= RELOAD_SETTLE_EVALS;
      end else if (eval && settling) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign state = state_q;
  assign restart = restart_q;
  assign net_blame = (state_q == NET_ADMITTED) && (state_next == NET_EXCLUDED) && !set_reload;
  assign vote_valid = vote_valid_q;

endmodule
