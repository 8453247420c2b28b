// Event sources of the freshness channels
package wtb_top_fresh_pkg;
  timeunit 1ns; timeprecision 1ps;

  // One frame of a source: the gap in ns since the frame before, its sequence and its CRC
  typedef struct {
    int unsigned gap_ns;
    logic [7:0]  seq;
    logic [31:0] crc;
  } fresh_frame_t;

  // Frame timing of a vsync source, one missing frame and one early frame
  class vsync_source;
    rand int unsigned period_ns;
    rand int unsigned jitter_ns;
    rand int unsigned frames;
    rand int          missing_frame;
    rand int          early_frame;
    rand int unsigned early_by_ns;
    int unsigned      gap_ns[];

    constraint c_period {
      period_ns inside {[1500 : 6000]};
      jitter_ns <= period_ns / 32;
      frames inside {[12 : 40]};
    }
    // -1 leaves the fault out
    constraint c_faults {
      missing_frame inside {[-1 : 31]};
      early_frame inside {[-1 : 31]};
      missing_frame < int'(frames) - 2;
      early_frame < int'(frames) - 2;
      missing_frame == -1 || early_frame == -1 || missing_frame + 2 < early_frame ||
          early_frame + 2 < missing_frame;
      early_by_ns inside {[period_ns / 4 : period_ns / 2]};
    }

    function void post_randomize();
      gap_ns = new[frames];
      foreach (gap_ns[i]) begin
        int offset;
        offset = (jitter_ns == 0) ? 0 : int'($urandom_range(2 * jitter_ns)) - int'(jitter_ns);
        gap_ns[i] = int'(period_ns) + offset;
      end
      gap_ns[0] = period_ns;
      // a missing frame leaves a gap of two periods, an early one is followed by a longer gap
      if (missing_frame >= 0) begin
        gap_ns[missing_frame + 1] += gap_ns[missing_frame];
        gap_ns[missing_frame] = 0;
      end
      if (early_frame > 0) begin
        gap_ns[early_frame] -= early_by_ns;
        gap_ns[early_frame + 1] += early_by_ns;
      end
    endfunction
  endclass

  // Sequence numbers and frame CRCs, with runs of repeated CRCs and sequence slips
  class crc_source;
    rand int unsigned frames;
    rand logic [7:0]  first_seq;
    rand int unsigned runs;
    rand int unsigned longest_run;
    rand int unsigned slips;
    logic [7:0]       seq[];
    logic [31:0]      crc[];

    constraint c_stream {
      frames inside {[12 : 40]};
      runs <= 3;
      longest_run inside {[1 : 8]};
      slips <= 2;
    }

    function void post_randomize();
      logic [7:0] next_seq;
      seq = new[frames];
      crc = new[frames];
      next_seq = first_seq;
      foreach (seq[i]) begin
        seq[i] = next_seq;
        crc[i] = $urandom();
        next_seq++;
      end
      // a slip skips one number or repeats the last one
      repeat (slips) begin
        int at;
        at = int'($urandom_range(frames - 1, 1));
        if ($urandom_range(1)) begin
          for (int i = at; i < int'(frames); i++) seq[i] = seq[i] + 8'd1;
        end else begin
          for (int i = at; i < int'(frames); i++) seq[i] = seq[i] - 8'd1;
        end
      end
      repeat (runs) begin
        int at;
        int length;
        at = int'($urandom_range(frames - 2));
        length = int'($urandom_range(longest_run, 1));
        for (int i = at + 1; i <= at + length && i < int'(frames); i++) crc[i] = crc[at];
      end
    endfunction
  endclass

  // Heartbeat writes of software, one write a period with a random channel mask
  class heartbeat_source;
    rand int unsigned period_ns;
    rand int unsigned jitter_ns;
    rand int unsigned beats;
    rand logic [7:0]  channels;
    rand int          missing_beat;
    int unsigned      gap_ns[];

    constraint c_beats {
      period_ns inside {[2000 : 8000]};
      jitter_ns <= period_ns / 16;
      beats inside {[8 : 24]};
      channels != 8'h0;
      missing_beat inside {[-1 : 23]};
      missing_beat < int'(beats) - 1;
    }

    function void post_randomize();
      gap_ns = new[beats];
      foreach (gap_ns[i]) gap_ns[i] = period_ns - jitter_ns + $urandom_range(2 * jitter_ns);
      if (missing_beat >= 0) begin
        gap_ns[missing_beat + 1] += gap_ns[missing_beat];
        gap_ns[missing_beat] = 0;
      end
    endfunction
  endclass

  // One slot of the late-loosen test, per channel: how many cycles before the load that loosens
  // FRESH_MAX the interval goes late (negative: after it), by how much the load loosens, and how
  // long after the later of the two the closing event comes. The kind of each delay is drawn
  // outside the solver, because it spreads dist weights unevenly.
  class late_loosen_round;
    int unsigned      kind[8];
    rand int          delay[8];
    rand int unsigned loosen_ns[8];
    rand int unsigned close_after[8];

    constraint c_delay {
      foreach (delay[c]) {
        kind[c] == 0 -> delay[c] inside {[-8 : -1]};
        kind[c] == 1 -> delay[c] inside {[0 : 6]};
        kind[c] == 2 -> delay[c] inside {[7 : 60]};
        kind[c] == 3 -> delay[c] inside {[61 : 900]};
      }
    }
    constraint c_loosen {foreach (loosen_ns[c]) loosen_ns[c] inside {[200 : 500]};}
    constraint c_close {foreach (close_after[c]) close_after[c] inside {[12 : 160]};}

    function void draw_kinds();
      foreach (kind[c]) begin
        int unsigned roll;
        roll = $urandom_range(99);
        kind[c] = (roll < 15) ? 0 : (roll < 65) ? 1 : (roll < 82) ? 2 : 3;
      end
    endfunction
  endclass

  // A channel's frames from a timing source and a content source
  function automatic void merge_frames(vsync_source timing, crc_source content, ref fresh_frame_t frames[$]);
    int count;
    frames.delete();
    count = (timing.frames < content.frames) ? timing.frames : content.frames;
    for (int i = 0; i < count; i++) begin
      fresh_frame_t frame;
      // a missing frame has no gap of its own
      if (timing.gap_ns[i] == 0) continue;
      frame.gap_ns = timing.gap_ns[i];
      frame.seq = content.seq[i];
      frame.crc = content.crc[i];
      frames.push_back(frame);
    end
  endfunction

endpackage
