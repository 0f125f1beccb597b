// APB4 register block
//
// Writes are decoded from PADDR and complete in their first access cycle
// unless a commit window, a restore check or a busy bank read port holds
// them. They merge the strobed bytes into the current contents and take
// effect at the end of the completing cycle, and CMD writes reach the
// sequencer as one-cycle pulses in the following cycle. A read loads PRDATA
// and its error into registers in the first access cycle that nothing holds,
// which for the statistics window is the cycle of stat_rd.ack, and completes
// in the next cycle, so PRDATA never depends on PADDR in the same cycle.

module tic_regs
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tic_apb_if.completer apb,
    tic_host_if.regs host,
    tic_stat_rd_if.regs stat_rd,
    output cal_cfg_t cal_cfg,
    input cal_status_t cal_status,
    output logic irq
);

  localparam int unsigned IrqWidth = IrqUpdateDone + 1;
  localparam int unsigned WindowLsb = 8;
  localparam int unsigned KindLsb = 6;
  localparam int unsigned LaneLsb = 2;
  localparam logic [1:0] UnusedKind = 2'b11;
  localparam int unsigned ActiveWindowBit = 9;
  localparam int unsigned StatWindowLsb = LaneLsb + StatIndexWidth;

  cal_cfg_t cfg;
  mode_e mode_req;
  logic [IrqWidth-1:0] irq_status;
  logic [IrqWidth-1:0] irq_enable;
  logic [31:0] restore_crc;
  logic [NumCmds-1:0] cmd;

  logic [ApbAddrWidth-1:0] reg_addr;
  logic [ApbAddrWidth-WindowLsb-1:0] window;
  logic coef_kind_valid;
  logic [ApbDataWidth-1:0] byte_mask;
  logic [ApbDataWidth-1:0] current;
  logic [ApbDataWidth-1:0] strobed;
  logic [ApbDataWidth-1:0] merged;
  logic [ApbDataWidth-1:0] status;
  logic [IrqWidth-1:0] irq_set;
  logic [IrqWidth-1:0] irq_clear;
  logic [NumCmds-1:0] cmd_bits;
  step_cfg_t merged_step;

  logic [ApbDataWidth-1:0] register_view;
  logic register_mapped;
  logic register_read_only;
  logic shadow_sel;
  logic active_sel;
  logic coef_sel;
  logic stat_window;
  logic [StatIndexWidth-1:0] stat_index;
  logic stat_sel;
  logic mapped;
  logic read_only;
  logic cmd_sel;
  logic mode_req_sel;
  logic irq_status_sel;
  logic update_cfg_sel;

  logic partial_coef_write;
  logic write_hold;
  logic read_hold;
  logic access;
  logic read_take;
  logic read_ready;
  logic read_error;
  logic [ApbDataWidth-1:0] read_view;
  logic [ApbDataWidth-1:0] read_data;
  logic done;
  logic error;
  logic cmd_multiple;
  logic cmd_error;
  logic [4:0] log_windows_next;
  logic log_windows_error;
  logic write_done;
  logic foreground;

  // Step register layout, shared by OFFSET_STEP, GAIN_STEP and SKEW_STEP
  function automatic logic [31:0] step_view(input step_cfg_t step);
    return {
      3'b0, step.leak_shift, step.gear_updates, 3'b0, step.shift_final, 3'b0, step.shift_start
    };
  endfunction

  // Address decode
  assign reg_addr = {apb.paddr[ApbAddrWidth-1:2], 2'b00};
  assign window = apb.paddr[ApbAddrWidth-1:WindowLsb];
  assign coef_kind_valid = apb.paddr[WindowLsb-1:KindLsb] != UnusedKind;
  assign shadow_sel = window == RegShadowBase[ApbAddrWidth-1:WindowLsb] && coef_kind_valid;
  assign active_sel = window == RegActiveBase[ApbAddrWidth-1:WindowLsb] && coef_kind_valid;
  assign cmd_sel = reg_addr == RegCmd;
  assign mode_req_sel = reg_addr == RegModeReq;
  assign irq_status_sel = reg_addr == RegIrqStatus;
  assign update_cfg_sel = reg_addr == RegUpdateCfg;

  // Statistics window, mapped up to STAT_CONC_SQ_HIGH
  assign stat_window = reg_addr[ApbAddrWidth-1:StatWindowLsb] ==
      RegStatBase[ApbAddrWidth-1:StatWindowLsb];
  assign stat_index = reg_addr[StatWindowLsb-1:LaneLsb];
  assign stat_sel = stat_window && stat_index <= StatIndexWidth'(StatIndexConcSquareHigh);

  // STATUS
  always_comb begin
    status = '0;
    status[StatusModeLsb+:2] = host.mode;
    status[StatusCommitBusy] = host.commit_busy;
    status[StatusUpdateBusy] = host.update_busy;
    status[StatusSnapLock] = host.snap_lock;
    status[StatusSnapValid] = host.snap_valid;
    status[StatusRestoreBusy] = host.restore_busy;
    status[StatusModePending] = mode_req != host.mode;
  end

  // Contents of the addressed register outside the coefficient windows
  always_comb begin
    register_view = '0;
    register_mapped = 1'b1;
    register_read_only = 1'b0;
    case (reg_addr)
      RegId: begin
        register_view = IdValue;
        register_read_only = 1'b1;
      end
      RegModeReq: register_view[1:0] = mode_req;
      RegStatus: begin
        register_view = status;
        register_read_only = 1'b1;
      end
      RegCmd: register_view = '0;
      RegIrqStatus: register_view[IrqWidth-1:0] = irq_status;
      RegIrqEnable: register_view[IrqWidth-1:0] = irq_enable;
      RegSnapCrc: begin
        register_view = host.snap_crc;
        register_read_only = 1'b1;
      end
      RegRestoreCrc: register_view = restore_crc;
      RegUpdateCfg: begin
        register_view[10:8] = cfg.loop_enable;
        register_view[4:0]  = cfg.log_windows;
      end
      RegOffsetStep: register_view = step_view(cfg.step[LoopOffset]);
      RegGainStep: register_view = step_view(cfg.step[LoopGain]);
      RegSkewStep: register_view = step_view(cfg.step[LoopSkew]);
      RegOffsetStepMax: register_view[15:0] = cfg.step_max[LoopOffset];
      RegGainStepMax: register_view[15:0] = cfg.step_max[LoopGain];
      RegSkewStepMax: register_view[15:0] = cfg.step_max[LoopSkew];
      RegQualLevel: register_view[11:0] = cfg.qual_level;
      RegPowerFloor: register_view[23:0] = cfg.power_floor;
      RegClipCfg: register_view[4:0] = cfg.clip_shift;
      RegFreezeCfg: begin
        register_view[28:24] = cfg.conc_shift;
        register_view[20:16] = cfg.dc_shift;
        register_view[12:8]  = cfg.nyquist_shift;
        register_view[4:0]   = cfg.spread_shift;
      end
      RegHoldoff: register_view = {cfg.rx_holdoff, cfg.agc_holdoff};
      RegStarveLimit: register_view[23:0] = cfg.starve_limit;
      RegConvCfg: begin
        register_view[23:16] = cfg.conv_count;
        register_view[15:0]  = cfg.conv_threshold;
      end
      RegDivCfg: begin
        register_view[23:16] = cfg.div_count;
        register_view[15:0]  = cfg.div_threshold;
      end
      RegHealthOffset: begin
        register_view = cal_status.health[LoopOffset];
        register_read_only = 1'b1;
      end
      RegHealthGain: begin
        register_view = cal_status.health[LoopGain];
        register_read_only = 1'b1;
      end
      RegHealthSkew: begin
        register_view = cal_status.health[LoopSkew];
        register_read_only = 1'b1;
      end
      RegUpdateCount: begin
        register_view = cal_status.update_count;
        register_read_only = 1'b1;
      end
      RegWindowCount: begin
        register_view = cal_status.window_count;
        register_read_only = 1'b1;
      end
      RegGear: begin
        register_view[20:16] = cal_status.gear[LoopSkew];
        register_view[12:8]  = cal_status.gear[LoopGain];
        register_view[4:0]   = cal_status.gear[LoopOffset];
        register_read_only   = 1'b1;
      end
      default: register_mapped = 1'b0;
    endcase
  end

  // The coefficient word arrives late from the bank, so it joins last
  assign coef_sel = shadow_sel || active_sel;
  assign current = coef_sel ? ApbDataWidth'(signed'(host.coef_rdata)) : register_view;
  assign mapped = coef_sel || stat_sel || register_mapped;
  assign read_only = active_sel || stat_sel || (!coef_sel && register_read_only);
  assign read_view = stat_sel ? stat_rd.rdata : current;

  // Byte strobe merge
  always_comb begin
    for (int lane = 0; lane < ApbStrbWidth; lane++) begin
      byte_mask[8*lane+:8] = {8{apb.pstrb[lane]}};
    end
  end

  assign strobed = apb.pwdata & byte_mask;
  assign merged = (current & ~byte_mask) | strobed;
  assign merged_step = '{
          leak_shift: merged[28:24],
          gear_updates: merged[23:16],
          shift_final: merged[12:8],
          shift_start: merged[4:0]
      };
  assign cmd_bits = strobed[NumCmds-1:0];

  // Transfer checks
  assign foreground = host.mode == ModeForeground;
  assign cmd_multiple = (cmd_bits & (cmd_bits - 1'b1)) != '0;
  assign cmd_error = cmd_multiple ||
      ((cmd_bits[CmdCommit] || cmd_bits[CmdRestore]) && (!foreground || host.snap_lock)) ||
      (cmd_bits[CmdSnapshot] && host.snap_lock);

  // LOG_WINDOWS sits in byte 0, so the range check needs only that byte and
  // stays off the coefficient read path.
  assign log_windows_next = apb.pstrb[0] ? apb.pwdata[4:0] : cfg.log_windows;
  assign log_windows_error = log_windows_next < 5'(LogWindowsMin) ||
      log_windows_next > 5'(LogWindowsMax);

  assign error = !mapped || (apb.pwrite && (read_only ||
                                            (shadow_sel && !foreground) ||
                                            (cmd_sel && cmd_error) ||
                                            (update_cfg_sel && log_windows_error)));

  // The shadow merge needs the current value from the shared read port, so a
  // write that strobes only one of the two low bytes waits for the port like
  // a coefficient read.
  assign partial_coef_write = shadow_sel && (apb.pstrb[0] ^ apb.pstrb[1]);

  assign write_hold = ((shadow_sel || cmd_sel || mode_req_sel) &&
                       (host.commit_busy || host.commit_start || host.restore_busy)) ||
      (host.coef_busy && partial_coef_write);
  assign read_hold = (host.coef_busy && coef_sel) || (stat_sel && !stat_rd.ack);

  // Read data register
  assign access = rst_n && apb.psel && apb.penable;
  assign read_take = access && !apb.pwrite && !read_ready && !read_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ready <= 1'b0;
      read_error <= 1'b0;
    end else begin
      read_ready <= read_take;
      if (read_take) read_error <= !mapped;
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) read_data <= mapped ? read_view : '0;
  end

  // Completion
  assign done = access && (apb.pwrite ? !write_hold : read_ready);
  assign write_done = done && apb.pwrite && !error;

  assign apb.pready = done;
  assign apb.pslverr = done && (apb.pwrite ? error : read_error);
  assign apb.prdata = (access && read_ready) ? read_data : '0;

  // Read-write registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= CalCfgReset;
      mode_req <= ModeFreeze;
      irq_enable <= '0;
      restore_crc <= '0;
    end else if (write_done) begin
      case (reg_addr)
        RegModeReq: mode_req <= mode_e'(merged[1:0]);
        RegIrqEnable: irq_enable <= merged[IrqWidth-1:0] & IrqMask[IrqWidth-1:0];
        RegRestoreCrc: restore_crc <= merged;
        RegUpdateCfg: begin
          cfg.loop_enable <= merged[10:8];
          cfg.log_windows <= merged[4:0];
        end
        RegOffsetStep: cfg.step[LoopOffset] <= merged_step;
        RegGainStep: cfg.step[LoopGain] <= merged_step;
        RegSkewStep: cfg.step[LoopSkew] <= merged_step;
        RegOffsetStepMax: cfg.step_max[LoopOffset] <= merged[15:0];
        RegGainStepMax: cfg.step_max[LoopGain] <= merged[15:0];
        RegSkewStepMax: cfg.step_max[LoopSkew] <= merged[15:0];
        RegQualLevel: cfg.qual_level <= merged[11:0];
        RegPowerFloor: cfg.power_floor <= merged[23:0];
        RegClipCfg: cfg.clip_shift <= merged[4:0];
        RegFreezeCfg: begin
          cfg.conc_shift <= merged[28:24];
          cfg.dc_shift <= merged[20:16];
          cfg.nyquist_shift <= merged[12:8];
          cfg.spread_shift <= merged[4:0];
        end
        RegHoldoff: begin
          cfg.rx_holdoff  <= merged[31:16];
          cfg.agc_holdoff <= merged[15:0];
        end
        RegStarveLimit: cfg.starve_limit <= merged[23:0];
        RegConvCfg: begin
          cfg.conv_count <= merged[23:16];
          cfg.conv_threshold <= merged[15:0];
        end
        RegDivCfg: begin
          cfg.div_count <= merged[23:16];
          cfg.div_threshold <= merged[15:0];
        end
        default: ;
      endcase
    end
  end

  assign cal_cfg = cfg;

  // Commands
  always_ff @(posedge clk) begin
    if (!rst_n) cmd <= '0;
    else cmd <= (write_done && cmd_sel) ? cmd_bits : '0;
  end

  // Interrupt status: an event wins over a W1C write in the same cycle
  always_comb begin
    irq_set = '0;
    irq_set[IrqConvergedLsb+:NumLoops] = cal_status.converged_event;
    irq_set[IrqDivergedLsb+:NumLoops] = cal_status.diverged_event;
    irq_set[IrqRestoreError] = host.restore_error;
    irq_set[IrqStarved] = cal_status.starved_event;
    irq_set[IrqUpdateDone] = cal_status.update_done_event;
  end

  assign irq_clear = (write_done && irq_status_sel) ? strobed[IrqWidth-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq <= (irq_status & irq_enable) != '0;
    end
  end

  // Sequencer side
  assign host.mode_req = mode_req;
  assign host.cmd = cmd;
  assign host.restore_crc = restore_crc;
  // A write that strobes neither low byte leaves the field as it is, so it
  // skips the bank instead of writing back a value read from a busy port.
  assign host.coef_wr = write_done && shadow_sel && apb.pstrb[1:0] != 2'b00;
  assign host.coef_rd_active = apb.paddr[ActiveWindowBit];
  assign host.coef_kind = coef_kind_e'(apb.paddr[WindowLsb-1:KindLsb]);
  assign host.coef_lane = apb.paddr[KindLsb-1:LaneLsb];
  assign host.coef_wdata = merged[CoefWidth-1:0];

  // Statistics engine side, held until ack and dropped once the data is in
  assign stat_rd.req = access && !apb.pwrite && stat_sel && !read_ready;
  assign stat_rd.index = stat_index;

  logic unused_inputs;
  assign unused_inputs = ^{apb.pprot, apb.paddr[1:0], host.soft_reset};

endmodule
