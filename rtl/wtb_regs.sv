// APB4 register unit of clk_sys
//
// The address is decoded and the read data registered in the setup phase, so every sys register
// answers in the access phase with no wait state, except a commit right behind a write of PRI_INC
// or SLEW_RATE. Configuration lives in wtb_cfg_sets (shadow, active, LKG) and moves under
// wtb_commit_ctrl, timebase operations are held on the xfer bus with a toggle, and addresses of
// the ref window wait in wtb_ref_access for the clk_ref answer.
module wtb_regs
  import wtb_pkg::*;
#(
    parameter bit EN_FRESH = 1'b1,
    parameter bit EN_SELFTEST = 1'b1,
    parameter bit EN_LOCKSTEP = 1'b1,
    parameter bit EN_NET = 1'b1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           wtb_apb_if.completer                     apb,
           wtb_cfg_if.src                           cfg,
           wtb_xfer_if.sys                          xfer,
           wtb_tick_if.sink                         ticks,
    // detector, primary timer and output
    input  logic                                    lost_ref,
    input  logic                                    ref_stalled,
    output logic                                    lost_ref_clear,
    input  logic                                    slew_done,
    output logic                                    op_apply,
    input  time_t                                   out_time,
    input  logic                                    tb_valid,
    input  tb_status_t                              tb_status,
    // freshness unit
    input  logic                [       31:0]       fresh_status,
    input  logic                [FRESH_N-1:0][31:0] fresh_last,
    output logic                [FRESH_N-1:0]       heartbeat,
    // failover controller and fault levels
    output logic                                    manual_to_secondary,
    output logic                                    manual_to_primary,
    output logic                                    sys_irq,
    output logic                                    fault_access,
    output logic                                    fault_reg_integrity
);

  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned INDEX_W = 7;

  // SYS_FAULT and SYS_IRQ_EN bits
  localparam int unsigned SF_LOST_REF = 0;
  localparam int unsigned SF_ACCESS = 1;
  localparam int unsigned SF_REG_INTEGRITY = 2;
  localparam int unsigned SF_STEP_REFUSED = 3;
  localparam int unsigned SF_COMMIT_REFUSED = 4;
  localparam int unsigned SF_COMMIT_TIMEOUT = 5;
  localparam int unsigned SF_REF_TIMEOUT = 6;
  localparam int unsigned SF_ROLLBACK = 7;
  localparam int unsigned SF_W = 8;

  // CTRL, LOCK, STATUS and OP_STATUS fields
  localparam int unsigned CTRL_COMMIT = 0;
  localparam int unsigned CTRL_TO_SECONDARY = 1;
  localparam int unsigned CTRL_TO_PRIMARY = 2;
  localparam int unsigned LOCK_UNLOCKED = 0;
  localparam int unsigned LOCK_KEY1 = 1;
  localparam int unsigned ST_CODE = 0;
  localparam int unsigned ST_PENDING = 4;
  localparam int unsigned ST_BY_TIMEOUT = 5;
  localparam int unsigned ST_REF_IN_RESET = 6;
  localparam int unsigned ST_LOST_REF = 7;
  localparam int unsigned ST_UNLOCKED = 8;
  localparam int unsigned OPS_BUSY = 0;
  localparam int unsigned OPS_REFUSED = 1;
  localparam int unsigned OPS_APPLIED = 2;
  localparam int unsigned OPS_ABORTED = 3;
  localparam int unsigned OPS_KIND = 4;
  localparam int unsigned OUT_VALID = 8;
  localparam int unsigned BUILD_EN = 16;

  // Reset values of the control registers
  localparam logic [SF_W-1:0] SYS_IRQ_EN_RESET = SF_W'(1) << SF_LOST_REF;
  localparam logic [TIMEOUT_W-1:0] COMMIT_TIMEOUT_RESET = 16'd1024;
  localparam logic [TIMEOUT_W-1:0] REF_TIMEOUT_RESET = 16'd64;

  typedef enum logic [2:0] {
    RK_NONE,
    RK_RO,
    RK_RW,
    RK_CMD,
    RK_W1C,
    RK_LOCK,
    RK_SHADOW,
    RK_REF
  } reg_kind_e;

  typedef enum logic [1:0] {
    LS_LOCKED,
    LS_KEY1,
    LS_UNLOCKED
  } lock_state_e;

  // Address regions of the configuration sets
  typedef enum logic [1:0] {
    SET_NONE,
    SET_SHADOW,
    SET_ACTIVE,
    SET_LKG
  } set_region_e;

  localparam reg_addr_t SET_SPAN = 12'h200;

  set_region_e        set_region;
  logic               set_mapped;
  logic        [31:0] set_shadow_word;
  logic        [31:0] set_active_word;
  logic        [31:0] set_lkg_word;
  logic [INDEX_W-1:0] set_index;

  always_comb begin
    set_region = SET_NONE;
    if (apb.paddr >= R_PRI_INC_LO && apb.paddr < R_PRI_INC_LO + SET_SPAN) begin
      set_region = SET_SHADOW;
    end else if (apb.paddr >= R_PRI_INC_LO + ACTIVE_OFS &&
                 apb.paddr < R_PRI_INC_LO + ACTIVE_OFS + SET_SPAN) begin
      set_region = SET_ACTIVE;
    end else if (apb.paddr >= R_PRI_INC_LO + LKG_OFS &&
                 apb.paddr < R_PRI_INC_LO + LKG_OFS + SET_SPAN) begin
      set_region = SET_LKG;
    end
  end

  // The sets start at 0x100, 0x400 and 0x700 and span 0x200 bytes each, so inside a set the
  // word index is the address with bit 8 inverted outside the active set. Taking it straight
  // from the address keeps the region compares off the read path.
  assign set_index = {apb.paddr[8] ^ (apb.paddr[11:9] != 3'b010), apb.paddr[7:2]};

  // Register kind of an address
  function automatic reg_kind_e kind_of(reg_addr_t addr, set_region_e region, logic mapped);
    reg_kind_e kind;
    kind = RK_NONE;
    case (addr)
      R_ID, R_BUILD, R_STATUS, R_OP_STATUS, R_TIME_LO, R_TIME_MID, R_TIME_HI, R_OUT_STATUS,
          R_FRESH_STATUS:
      kind = RK_RO;
      R_LOCK: kind = RK_LOCK;
      R_CTRL, R_OP_CTRL, R_HEARTBEAT: kind = RK_CMD;
      R_SYS_FAULT: kind = RK_W1C;
      R_SYS_IRQ_EN, R_COMMIT_TIMEOUT, R_REF_TIMEOUT, R_OP_AMOUNT_LO, R_OP_AMOUNT_HI: kind = RK_RW;
      default: begin
        if (addr >= R_FRESH_LAST_BASE && addr < R_FRESH_LAST_BASE + reg_addr_t'(4 * FRESH_N)) begin
          kind = RK_RO;
        end else if (addr >= REF_BASE && addr <= REF_END) begin
          kind = RK_REF;
        end else if (mapped && region == SET_SHADOW) begin
          kind = RK_SHADOW;
        end else if (mapped && region != SET_NONE) begin
          kind = RK_RO;
        end
      end
    endcase
    if (addr[1:0] != 2'b00) kind = RK_NONE;
    return kind;
  endfunction

  // Writable offsets of the ref window, so a locked write elsewhere in the window is an
  // ordinary error and not an access violation
  function automatic logic ref_writable(reg_addr_t addr);
    case (addr)
      R_FAULT_STATUS_LO, R_FAULT_STATUS_HI, R_LOG_INDEX, R_LOG_RETIRE, R_SERVO_TRIM, R_REF_SCRATCH:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Only HEARTBEAT, SYS_FAULT and LOCK may be written without the unlock
  function automatic logic protected_of(reg_addr_t addr, reg_kind_e kind);
    return !(addr == R_HEARTBEAT || kind == RK_W1C || kind == RK_LOCK);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State read by the setup-phase mux, declared ahead

  lock_state_e                    lock_q;
  logic           [     SF_W-1:0] sys_fault;
  logic           [     SF_W-1:0] irq_en;
  logic           [TIMEOUT_W-1:0] commit_timeout;
  logic           [TIMEOUT_W-1:0] ref_timeout;
  logic signed    [         63:0] op_amount;
  op_kind_e                       op_last_kind;
  logic                           op_busy;
  logic                           op_refused;
  logic                           op_applied;
  logic                           op_aborted;
  logic                           commit_pending;
  logic                           commit_by_timeout;
  commit_status_e                 commit_code;
  commit_status_e                 check_code;
  logic                           check_ready;
  logic                           sets_integrity;
  logic                           ctl_mismatch_irq;
  logic                           ctl_mismatch_commit;
  logic                           ctl_mismatch_ref;
  logic                           integrity_q;

  // ---------------------------------------------------------------------------------------------
  // Setup phase: decode and read data

  reg_kind_e                      dec_kind_q;
  logic                           dec_protect_q;
  logic                           dec_valid_q;
  logic           [         31:0] rdata_q;
  set_region_e                    region_q;
  logic           [         31:0] shadow_rdata_q;
  logic           [         31:0] active_rdata_q;
  logic           [         31:0] lkg_rdata_q;
  reg_addr_t                      addr_q;
  logic                           write_q;
  logic           [         31:0] wdata_q;
  logic           [          3:0] strb_q;
  logic                           privileged_q;
  logic           [  INDEX_W-1:0] write_index_q;
  reg_kind_e                      setup_kind;
  logic           [         31:0] setup_rdata;
  logic                           capture;
  logic                           access;
  logic                           first;
  logic                           pready;
  logic                           pslverr;

  assign setup_kind = kind_of(apb.paddr, set_region, set_mapped);

  // The request is registered here too, and the access phase works from these copies only,
  // so no path runs from an APB input to PREADY, PSLVERR or PRDATA. An access phase with no
  // decode behind it (its setup phase fell into reset) is decoded here and answered one cycle
  // later.
  assign capture = apb.psel && (!apb.penable || !dec_valid_q);

  reg_addr_t fresh_offset;

  assign fresh_offset = apb.paddr - R_FRESH_LAST_BASE;

  always_comb begin
    setup_rdata = '0;
    case (apb.paddr)
      R_ID: setup_rdata = ID_VALUE;
      R_BUILD: begin
        setup_rdata[15:0] = VERSION_VALUE;
        setup_rdata[BUILD_EN+:4] = {EN_NET, EN_LOCKSTEP, EN_SELFTEST, EN_FRESH};
      end
      R_LOCK: begin
        setup_rdata[LOCK_UNLOCKED] = lock_q == LS_UNLOCKED;
        setup_rdata[LOCK_KEY1] = lock_q == LS_KEY1;
      end
      R_STATUS: begin
        setup_rdata[ST_CODE+:4] = commit_code;
        setup_rdata[ST_PENDING] = commit_pending;
        setup_rdata[ST_BY_TIMEOUT] = commit_by_timeout;
        setup_rdata[ST_REF_IN_RESET] = ticks.ref_in_reset;
        setup_rdata[ST_LOST_REF] = lost_ref;
        setup_rdata[ST_UNLOCKED] = lock_q == LS_UNLOCKED;
      end
      R_SYS_FAULT: setup_rdata[SF_W-1:0] = sys_fault;
      R_SYS_IRQ_EN: setup_rdata[SF_W-1:0] = irq_en;
      R_COMMIT_TIMEOUT: setup_rdata[TIMEOUT_W-1:0] = commit_timeout;
      R_REF_TIMEOUT: setup_rdata[TIMEOUT_W-1:0] = ref_timeout;
      R_OP_AMOUNT_LO: setup_rdata = op_amount[31:0];
      R_OP_AMOUNT_HI: setup_rdata = op_amount[63:32];
      R_OP_STATUS: begin
        setup_rdata[OPS_BUSY] = op_busy;
        setup_rdata[OPS_REFUSED] = op_refused;
        setup_rdata[OPS_APPLIED] = op_applied;
        setup_rdata[OPS_ABORTED] = op_aborted;
        setup_rdata[OPS_KIND+:2] = op_last_kind;
      end
      R_TIME_LO: setup_rdata = out_time[31:0];
      R_TIME_MID: setup_rdata = out_time[63:32];
      R_TIME_HI: setup_rdata = out_time[95:64];
      R_OUT_STATUS: begin
        setup_rdata[TB_STATUS_W-1:0] = tb_status;
        setup_rdata[OUT_VALID] = tb_valid;
      end
      R_FRESH_STATUS: setup_rdata = EN_FRESH ? fresh_status : '0;
      default: begin
        if (apb.paddr >= R_FRESH_LAST_BASE && apb.paddr < R_FRESH_LAST_BASE + reg_addr_t'(4 * FRESH_N)) begin
          setup_rdata = EN_FRESH ? fresh_last[fresh_offset[4:2]] : '0;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_kind_q     <= RK_NONE;
      dec_protect_q  <= 1'b0;
      dec_valid_q    <= 1'b0;
      rdata_q        <= '0;
      region_q       <= SET_NONE;
      shadow_rdata_q <= '0;
      active_rdata_q <= '0;
      lkg_rdata_q    <= '0;
      addr_q         <= '0;
      write_q        <= 1'b0;
      wdata_q        <= '0;
      strb_q         <= '0;
      privileged_q   <= 1'b0;
      write_index_q  <= '0;
    end else begin
      if (capture) begin
        dec_kind_q     <= setup_kind;
        dec_protect_q  <= protected_of(apb.paddr, setup_kind);
        rdata_q        <= setup_rdata;
        region_q       <= set_region;
        shadow_rdata_q <= set_shadow_word;
        active_rdata_q <= set_active_word;
        lkg_rdata_q    <= set_lkg_word;
        addr_q         <= apb.paddr;
        write_q        <= apb.pwrite;
        wdata_q        <= apb.pwdata;
        strb_q         <= apb.pstrb;
        privileged_q   <= apb.pprot[0];
        write_index_q  <= set_index;
      end
      if (capture) begin
        dec_valid_q <= 1'b1;
      end else if (access && pready) begin
        dec_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Access phase: checks

  logic ref_busy;
  logic ref_done;
  logic ref_err;
  logic [31:0] ref_rdata;
  logic ref_timeout_event;
  logic ref_down;
  logic commit_hold;
  logic wr;
  logic full_strb;
  logic unlocked;
  logic err_unmapped;
  logic err_priv;
  logic err_ro;
  logic err_lock;
  logic err_strb;
  logic err_frozen;
  logic err_base;
  logic base_ok;
  logic access_violation;

  // The requester must follow a setup phase with its access phase and hold it until PREADY,
  // so dec_valid_q stands for PSEL and PENABLE here (the checker asserts it). The reset
  // asserts before the first clock edge of the reset, and the decode register is only
  // cleared at that edge, so the reset itself gates the access phase.
  assign access = rst_n && dec_valid_q;
  assign first = access && !ref_busy && !commit_hold;
  assign ref_down = lost_ref || ticks.ref_in_reset;
  assign wr = write_q;
  assign full_strb = strb_q == 4'hF;
  assign unlocked = lock_q == LS_UNLOCKED;

  // A commit right behind a write of PRI_INC or SLEW_RATE waits until the slew step rule has
  // caught up with the shadow
  assign commit_hold = wr && addr_q == R_CTRL && wdata_q[CTRL_COMMIT] && !check_ready;

  assign err_unmapped = dec_kind_q == RK_NONE;
  assign err_priv = wr && !privileged_q && dec_kind_q != RK_LOCK;
  assign err_ro = wr && dec_kind_q == RK_RO;
  assign err_lock = wr && dec_protect_q && !unlocked;
  assign err_strb = wr && !full_strb &&
      (dec_kind_q == RK_CMD || dec_kind_q == RK_W1C || dec_kind_q == RK_LOCK || dec_kind_q == RK_REF);
  assign err_frozen = wr && dec_kind_q == RK_SHADOW && commit_pending;
  assign err_base = err_unmapped || err_priv || err_ro || err_lock || err_strb || err_frozen;
  assign base_ok = first && wr && !err_base;
  assign access_violation = first && wr && (err_priv || (err_lock && !err_unmapped && !err_ro &&
      (dec_kind_q != RK_REF || ref_writable(
      addr_q
  ))));

  // Register selects
  logic sel_lock;
  logic sel_ctrl;
  logic sel_op_ctrl;
  logic sel_heartbeat;
  logic sel_sys_fault;
  logic sel_irq_en;
  logic sel_commit_timeout;
  logic sel_ref_timeout;
  logic sel_amount_lo;
  logic sel_amount_hi;

  assign sel_lock = addr_q == R_LOCK;
  assign sel_ctrl = addr_q == R_CTRL;
  assign sel_op_ctrl = addr_q == R_OP_CTRL;
  assign sel_heartbeat = addr_q == R_HEARTBEAT;
  assign sel_sys_fault = addr_q == R_SYS_FAULT;
  assign sel_irq_en = addr_q == R_SYS_IRQ_EN;
  assign sel_commit_timeout = addr_q == R_COMMIT_TIMEOUT;
  assign sel_ref_timeout = addr_q == R_REF_TIMEOUT;
  assign sel_amount_lo = addr_q == R_OP_AMOUNT_LO;
  assign sel_amount_hi = addr_q == R_OP_AMOUNT_HI;

  // CTRL commands
  logic commit_bit;
  logic to_secondary_bit;
  logic to_primary_bit;
  logic commit_unready;
  logic ctrl_err;
  logic commit_start;
  logic commit_refuse;
  commit_status_e refuse_code;

  assign commit_bit = wdata_q[CTRL_COMMIT];
  assign to_secondary_bit = wdata_q[CTRL_TO_SECONDARY];
  assign to_primary_bit = wdata_q[CTRL_TO_PRIMARY];
  assign commit_unready = commit_pending || check_code != CS_OK;
  assign ctrl_err = (commit_bit && commit_unready) || (to_secondary_bit && to_primary_bit);
  assign commit_start = base_ok && sel_ctrl && commit_bit && !ctrl_err;
  assign commit_refuse = base_ok && sel_ctrl && commit_bit && commit_unready;
  assign refuse_code = commit_pending ? CS_BUSY : check_code;

  // Timebase operation requests
  logic op_err;
  logic step_refused;

  // Response
  logic cmd_err;
  logic ref_imm_err;
  logic ref_start;

  assign cmd_err = (sel_ctrl && ctrl_err) || (sel_op_ctrl && op_err);
  assign ref_imm_err = err_priv || err_lock || err_strb || ref_down;
  assign ref_start = first && dec_kind_q == RK_REF && !ref_imm_err;

  always_comb begin
    pready  = 1'b0;
    pslverr = 1'b0;
    if (access) begin
      if (dec_kind_q != RK_REF) begin
        pready  = first;
        pslverr = first && (err_base || (wr && cmd_err));
      end else if (first) begin
        pready  = ref_imm_err;
        pslverr = ref_imm_err;
      end else begin
        pready  = ref_done;
        pslverr = ref_done && ref_err;
      end
    end
  end

  assign apb.pready  = pready;
  assign apb.pslverr = pslverr;

  // The setup phase registers the word of each configuration set beside the other registers,
  // and the choice between them and the zero of an unmapped read wait for the access phase.
  // The address decode that picks the set and tests the mapping is too late on the setup path
  // otherwise, and the output has time for one more multiplexer.
  always_comb begin
    if (dec_kind_q == RK_REF) begin
      apb.prdata = ref_rdata;
    end else if (dec_kind_q == RK_NONE) begin
      apb.prdata = '0;
    end else begin
      case (region_q)
        SET_SHADOW: apb.prdata = shadow_rdata_q;
        SET_ACTIVE: apb.prdata = active_rdata_q;
        SET_LKG: apb.prdata = lkg_rdata_q;
        default: apb.prdata = rdata_q;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Unlock sequence

  logic write_event;

  assign write_event = first && wr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_q <= LS_LOCKED;
    end else if (write_event) begin
      if (sel_lock && dec_kind_q == RK_LOCK) begin
        if (full_strb && wdata_q == UNLOCK_KEY1) begin
          lock_q <= LS_KEY1;
        end else if (full_strb && wdata_q == UNLOCK_KEY2 && lock_q == LS_KEY1) begin
          lock_q <= LS_UNLOCKED;
        end else begin
          lock_q <= LS_LOCKED;
        end
      end else if (lock_q == LS_KEY1 || commit_start) begin
        lock_q <= LS_LOCKED;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Control registers, stored with complements

  logic [31:0] strb_mask;
  logic [31:0] ctl_word;
  logic        rw_ok;

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      strb_mask[8*b+:8] = {8{strb_q[b]}};
    end
  end

  assign rw_ok = base_ok && dec_kind_q == RK_RW;

  always_comb begin
    ctl_word = '0;
    case (1'b1)
      sel_irq_en: ctl_word[SF_W-1:0] = irq_en;
      sel_commit_timeout: ctl_word[TIMEOUT_W-1:0] = commit_timeout;
      sel_ref_timeout: ctl_word[TIMEOUT_W-1:0] = ref_timeout;
      default: ctl_word = '0;
    endcase
    ctl_word = (ctl_word & ~strb_mask) | (wdata_q & strb_mask);
  end

  wtb_cpl_reg #(
      .WIDTH      (SF_W),
      .RESET_VALUE(SYS_IRQ_EN_RESET)
  ) u_irq_en (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (rw_ok && sel_irq_en),
      .d       (ctl_word[SF_W-1:0]),
      .q       (irq_en),
      .mismatch(ctl_mismatch_irq)
  );

  wtb_cpl_reg #(
      .WIDTH      (TIMEOUT_W),
      .RESET_VALUE(COMMIT_TIMEOUT_RESET)
  ) u_commit_timeout (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (rw_ok && sel_commit_timeout),
      .d       (ctl_word[TIMEOUT_W-1:0]),
      .q       (commit_timeout),
      .mismatch(ctl_mismatch_commit)
  );

  wtb_cpl_reg #(
      .WIDTH      (TIMEOUT_W),
      .RESET_VALUE(REF_TIMEOUT_RESET)
  ) u_ref_timeout (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (rw_ok && sel_ref_timeout),
      .d       (ctl_word[TIMEOUT_W-1:0]),
      .q       (ref_timeout),
      .mismatch(ctl_mismatch_ref)
  );

  // ---------------------------------------------------------------------------------------------
  // Configuration sets and commit

  logic               active_we;
  logic               active_from_lkg;
  logic               lkg_we;
  logic               load_pulse;
  logic               commit_timeout_event;
  logic               rollback_event;

  wtb_cfg_sets #(
      .EN_FRESH   (EN_FRESH),
      .EN_SELFTEST(EN_SELFTEST),
      .EN_NET     (EN_NET),
      .INDEX_W    (INDEX_W)
  ) u_sets (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_en       (base_ok && dec_kind_q == RK_SHADOW),
      .write_index    (write_index_q),
      .write_data     (wdata_q),
      .write_strb     (strb_q),
      .active_we      (active_we),
      .active_from_lkg(active_from_lkg),
      .lkg_we         (lkg_we),
      .read_index     (set_index),
      .read_mapped    (set_mapped),
      .read_shadow    (set_shadow_word),
      .read_active    (set_active_word),
      .read_lkg       (set_lkg_word),
      .shadow         (xfer.shadow),
      .active         (cfg.active),
      .lkg            (xfer.lkg),
      .check_code     (check_code),
      .check_ready    (check_ready),
      .integrity_error(sets_integrity)
  );

  assign xfer.active = cfg.active;
  assign cfg.load = load_pulse;

  wtb_commit_ctrl #(
      .TIMEOUT_W(TIMEOUT_W)
  ) u_commit (
      .clk               (clk),
      .rst_n             (rst_n),
      .commit_start      (commit_start),
      .commit_refuse     (commit_refuse),
      .refuse_code       (refuse_code),
      .timeout_limit     (commit_timeout),
      .tick              (ticks.tick),
      .tick_load_gen     (ticks.bundle.load_gen),
      .tick_cfg_load     (ticks.bundle.load_kind.cfg_load),
      .tick_lkg_load     (ticks.bundle.load_kind.lkg_load),
      .tick_lkg_update   (ticks.bundle.load_kind.lkg_update),
      .ref_in_reset      (ticks.ref_in_reset),
      .ref_stalled       (ref_stalled),
      .active_we         (active_we),
      .active_from_lkg   (active_from_lkg),
      .lkg_we            (lkg_we),
      .load_pulse        (load_pulse),
      .commit_tgl        (xfer.commit_tgl),
      .load_ack          (xfer.load_ack),
      .pending           (commit_pending),
      .applied_by_timeout(commit_by_timeout),
      .status_code       (commit_code),
      .timeout_event     (commit_timeout_event),
      .rollback_event    (rollback_event)
  );

  // ---------------------------------------------------------------------------------------------
  // Timebase operations

  wtb_op_ctrl u_op (
      .clk          (clk),
      .rst_n        (rst_n),
      .amount_lo_we (rw_ok && sel_amount_lo),
      .amount_hi_we (rw_ok && sel_amount_hi),
      .wdata        (wdata_q),
      .strb_mask    (strb_mask),
      .request      (base_ok && sel_op_ctrl),
      .request_kind (op_kind_e'(wdata_q[1:0])),
      .tick         (ticks.tick),
      .tick_op_ack  (ticks.bundle.op_ack),
      .ref_in_reset (ticks.ref_in_reset),
      .slew_done    (slew_done),
      .amount       (op_amount),
      .busy         (op_busy),
      .refused      (op_refused),
      .applied      (op_applied),
      .aborted      (op_aborted),
      .last_kind    (op_last_kind),
      .request_err  (op_err),
      .step_refused (step_refused),
      .apply        (op_apply),
      .op           (xfer.op),
      .op_tgl       (xfer.op_tgl)
  );

  // ---------------------------------------------------------------------------------------------
  // Ref register window

  wtb_ref_access #(
      .TIMEOUT_W(TIMEOUT_W)
  ) u_ref_access (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (ref_start),
      .addr         (addr_q),
      .write        (write_q),
      .wdata        (wdata_q),
      .strb         (strb_q),
      .timeout_limit(ref_timeout),
      .ref_in_reset (ticks.ref_in_reset),
      .lost_ref     (lost_ref),
      .busy         (ref_busy),
      .done         (ref_done),
      .rdata        (ref_rdata),
      .err          (ref_err),
      .timed_out    (ref_timeout_event),
      .req_tgl      (xfer.reg_req_tgl),
      .req_live     (xfer.reg_req_live),
      .req_addr     (xfer.reg_addr),
      .req_write    (xfer.reg_write),
      .req_wdata    (xfer.reg_wdata),
      .req_strb     (xfer.reg_strb),
      .ack_tgl      (xfer.reg_ack_tgl),
      .ack_live     (xfer.reg_ack_live),
      .ack_rdata    (xfer.reg_rdata),
      .ack_err      (xfer.reg_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Sys faults, interrupt and command pulses

  logic [   SF_W-1:1] sys_fault_q;
  logic [   SF_W-1:1] fault_set;
  logic [   SF_W-1:0] fault_clear;
  logic               w1c_ok;
  logic               irq_q;
  logic               access_q;
  logic               to_secondary_q;
  logic               to_primary_q;
  logic [FRESH_N-1:0] heartbeat_q;
  logic               cmd_ok;

  assign w1c_ok = base_ok && dec_kind_q == RK_W1C && sel_sys_fault;
  assign cmd_ok = base_ok && dec_kind_q == RK_CMD && !cmd_err;

  always_comb begin
    fault_set = '0;
    fault_set[SF_ACCESS] = access_violation;
    fault_set[SF_REG_INTEGRITY] = integrity_q;
    fault_set[SF_STEP_REFUSED] = step_refused;
    fault_set[SF_COMMIT_REFUSED] = commit_refuse;
    fault_set[SF_COMMIT_TIMEOUT] = commit_timeout_event;
    fault_set[SF_REF_TIMEOUT] = ref_timeout_event;
    fault_set[SF_ROLLBACK] = rollback_event;
  end

  assign fault_clear = w1c_ok ? wdata_q[SF_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sys_fault_q    <= '0;
      integrity_q    <= 1'b0;
      irq_q          <= 1'b0;
      access_q       <= 1'b0;
      to_secondary_q <= 1'b0;
      to_primary_q   <= 1'b0;
      heartbeat_q    <= '0;
    end else begin
      sys_fault_q <= (sys_fault_q & ~fault_clear[SF_W-1:1]) | fault_set;
      integrity_q <= sets_integrity || ctl_mismatch_irq || ctl_mismatch_commit || ctl_mismatch_ref;
      irq_q <= |(sys_fault & irq_en);
      access_q <= access_violation;
      to_secondary_q <= cmd_ok && sel_ctrl && to_secondary_bit;
      to_primary_q <= cmd_ok && sel_ctrl && to_primary_bit;
      heartbeat_q <= (EN_FRESH && cmd_ok && sel_heartbeat) ? wdata_q[FRESH_N-1:0] : '0;
    end
  end

  assign sys_irq = irq_q;
  assign manual_to_secondary = to_secondary_q;
  assign manual_to_primary = to_primary_q;
  assign heartbeat = heartbeat_q;
  assign fault_access = access_q;
  assign fault_reg_integrity = integrity_q;

  // SYS_FAULT bit 0 is the sticky lost flag of the lost clk_ref check itself, not a copy, so it
  // always agrees with STATUS bit 7. That check ignores the clear while clk_ref is still stalled.
  // The clear leaves here unregistered, so a read right behind the write already sees the flag
  // clear.
  assign sys_fault = {sys_fault_q, lost_ref};
  assign lost_ref_clear = fault_clear[SF_LOST_REF];

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{
    ticks.tick_num,
    ticks.bundle,
    apb.pprot[2:1],
    fresh_offset[APB_ADDR_W-1:5],
    fresh_offset[1:0]
  };

endmodule
