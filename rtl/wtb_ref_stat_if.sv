// Status and control of the clk_ref units behind the ref register window
interface wtb_ref_stat_if;
  import wtb_pkg::*;

  // fault unit
  fault_vec_t                 fault_status;
  fault_vec_t                 fault_live;
  react_t                     react_level;
  logic       [  LOG_IDX_W:0] log_count;
  logic       [LOG_OVF_W-1:0] log_overflow;
  logic       [LOG_SEQ_W-1:0] log_next_seq;
  logic       [LOG_IDX_W-1:0] log_index;
  fault_vec_t                 log_vec;
  logic       [     NS_W-1:0] log_time;
  logic       [LOG_SEQ_W-1:0] log_seq;
  fault_vec_t                 fault_clear;
  logic                       log_retire;

  // detector
  logic       [          7:0] det_status;
  logic       [    DEV_W-1:0] det_fast_val;
  logic       [    DEV_W-1:0] det_slow_val;
  logic       [    DEV_W-1:0] det_phase_val;
  logic       [    DEV_W-1:0] det_slot_dev;

  // cross-check
  offset_t                    xc_offset;
  logic       [          7:0] xc_status;

  // servo and secondary timer
  trim_t                      servo_trim;
  logic       [          7:0] servo_status;
  trim_t                      manual_trim;
  time_t                      sec_time;

  // self-test
  logic       [         31:0] selftest_status;

  // network checks and vote, in the layouts of their window registers
  logic [NET_KINDS-1:0][NET_DEV_W-1:0] net_nr_val;
  logic [NET_KINDS-1:0][NET_DEV_W-1:0] net_pn_val;
  logic       [         31:0] net_status;
  logic       [         31:0] vote_blames;
  logic       [         31:0] vote_net;

  modport regs(
      input fault_status,
      input fault_live,
      input react_level,
      input log_count,
      input log_overflow,
      input log_next_seq,
      output log_index,
      input log_vec,
      input log_time,
      input log_seq,
      output fault_clear,
      output log_retire,
      input det_status,
      input det_fast_val,
      input det_slow_val,
      input det_phase_val,
      input det_slot_dev,
      input xc_offset,
      input xc_status,
      input servo_trim,
      input servo_status,
      output manual_trim,
      input sec_time,
      input selftest_status,
      input net_nr_val,
      input net_pn_val,
      input net_status,
      input vote_blames,
      input vote_net
  );

  modport fault(
      output fault_status,
      output fault_live,
      output react_level,
      output log_count,
      output log_overflow,
      output log_next_seq,
      input log_index,
      output log_vec,
      output log_time,
      output log_seq,
      input fault_clear,
      input log_retire
  );

  modport det(
      output det_status,
      output det_fast_val,
      output det_slow_val,
      output det_phase_val,
      output det_slot_dev
  );

  modport xc(output xc_offset, output xc_status);

  modport servo(output servo_trim, output servo_status, input manual_trim);

  modport sec(output sec_time);

  modport selftest(output selftest_status);

  modport net(output net_nr_val, output net_pn_val);

  modport vote(output net_status, output vote_blames, output vote_net);
endinterface
