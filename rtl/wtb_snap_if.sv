// Snapshot pairs and clk_sys levels as seen in clk_ref
interface wtb_snap_if;
  import wtb_pkg::*;

  logic                        snap_valid;
  snap_t                       snap;
  logic       [ACT_CODE_W-1:0] act_code;
  logic                        ref_gap;
  logic                        sys_in_reset;
  fault_vec_t                  sys_faults;

  modport bridge(
      output snap_valid,
      output snap,
      output act_code,
      output ref_gap,
      output sys_in_reset,
      output sys_faults
  );

  modport sink(
      input snap_valid,
      input snap,
      input act_code,
      input ref_gap,
      input sys_in_reset,
      input sys_faults
  );
endinterface
