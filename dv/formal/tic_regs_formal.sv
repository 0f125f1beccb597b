// Register block with its APB requester, for the proofs
//
// Properties picks the property set: "writes" (APB completer rules, register
// writes and commit-window holds), "irq" (IRQ_ENABLE and IRQ_STATUS written
// only by completed writes) or "wait" (no transfer waits forever).

module tic_regs_formal
  import tic_pkg::*;
#(
    parameter string Properties = "writes"
) (
    input logic clk,
    input logic rst_n,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbDataWidth-1:0] pwdata,
    input logic [ApbStrbWidth-1:0] pstrb,
    input logic [2:0] pprot,
    input logic [CoefWidth-1:0] coef_rdata,
    input logic coef_busy,
    input mode_e mode,
    input logic commit_busy,
    input logic commit_start,
    input logic restore_busy,
    input logic update_busy,
    input logic snap_lock,
    input logic snap_valid,
    input logic [31:0] snap_crc,
    input logic restore_error,
    input logic soft_reset,
    input logic stat_ack,
    input logic [ApbDataWidth-1:0] stat_rdata,
    input cal_status_t cal_status
);

  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;
  mode_e mode_req;
  logic [NumCmds-1:0] cmd;
  logic [31:0] restore_crc;
  logic coef_wr;
  logic coef_rd_active;
  coef_kind_e coef_kind;
  logic [LaneIdxWidth-1:0] coef_lane;
  logic [CoefWidth-1:0] coef_wdata;
  logic stat_req;
  logic [StatIndexWidth-1:0] stat_index;
  cal_cfg_t cal_cfg;
  logic irq;
  logic initial_cycle = 1'b1;

  tic_apb_if apb ();
  tic_host_if host ();
  tic_stat_rd_if stat_rd ();

  // APB
  assign apb.paddr = paddr;
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  // Sequencer
  assign mode_req = host.mode_req;
  assign cmd = host.cmd;
  assign restore_crc = host.restore_crc;
  assign coef_wr = host.coef_wr;
  assign coef_rd_active = host.coef_rd_active;
  assign coef_kind = host.coef_kind;
  assign coef_lane = host.coef_lane;
  assign coef_wdata = host.coef_wdata;
  assign host.coef_rdata = coef_rdata;
  assign host.coef_busy = coef_busy;
  assign host.mode = mode;
  assign host.commit_busy = commit_busy;
  assign host.commit_start = commit_start;
  assign host.restore_busy = restore_busy;
  assign host.update_busy = update_busy;
  assign host.snap_lock = snap_lock;
  assign host.snap_valid = snap_valid;
  assign host.snap_crc = snap_crc;
  assign host.restore_error = restore_error;
  assign host.soft_reset = soft_reset;

  // Statistics window
  assign stat_req = stat_rd.req;
  assign stat_index = stat_rd.index;
  assign stat_rd.ack = stat_ack;
  assign stat_rd.rdata = stat_rdata;

  tic_regs u_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb       (apb),
      .host      (host),
      .stat_rd   (stat_rd),
      .cal_cfg   (cal_cfg),
      .cal_status(cal_status),
      .irq       (irq)
  );

  tic_apb_requester_formal u_requester (.*);

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  assume property (@(posedge clk) !initial_cycle || !rst_n);

  if (Properties == "writes") begin : g_writes
    logic access;
    logic write_ok;
    logic window;
    logic was_reset = 1'b1;
    logic was_write_ok;
    logic was_window;
    mode_e last_mode;
    logic last_snap_lock;
    logic [NumCmds-1:0] last_cmd;
    cal_cfg_t last_cfg;
    mode_e last_mode_req;
    logic [31:0] last_restore_crc;
    logic registers_changed;
    logic running;

    assign access = rst_n && psel && penable;
    assign write_ok = access && pwrite && pready && !pslverr;
    assign window = commit_busy || commit_start || restore_busy;
    assign running = rst_n && !was_reset;

    always_ff @(posedge clk) begin
      was_reset <= !rst_n;
      was_write_ok <= write_ok;
      was_window <= window;
      last_mode <= mode;
      last_snap_lock <= snap_lock;
      last_cmd <= cmd;
      last_cfg <= cal_cfg;
      last_mode_req <= mode_req;
      last_restore_crc <= restore_crc;
    end

    assign registers_changed = cal_cfg != last_cfg || mode_req != last_mode_req ||
        restore_crc != last_restore_crc;

    // Completer
    ready_in_access :
    assert property (@(posedge clk) !pready || access);

    error_with_ready :
    assert property (@(posedge clk) !pslverr || pready);

    rdata_only_on_read :
    assert property (@(posedge clk) prdata == '0 || (pready && !pwrite && !pslverr));

    // Register writes, seen at the outputs that carry the registers
    registers_only_by_write :
    assert property (@(posedge clk) !(running && registers_changed) || was_write_ok);

    command_only_by_write :
    assert property (@(posedge clk) !running || cmd == '0 || was_write_ok);

    shadow_only_by_write :
    assert property (@(posedge clk) !coef_wr || write_ok);

    // Refused writes
    command_one_hot :
    assert property (@(posedge clk) !running || (cmd & (cmd - 1'b1)) == '0);

    // Every transfer has a setup cycle, so two commands are never adjacent
    command_spaced :
    assert property (@(posedge clk) !running || cmd == '0 || last_cmd == '0);

    commit_in_foreground :
    assert property (@(posedge clk)
        !(running && (cmd[CmdCommit] || cmd[CmdRestore])) ||
        (last_mode == ModeForeground && !last_snap_lock));

    snapshot_unlocked :
    assert property (@(posedge clk) !(running && cmd[CmdSnapshot]) || !last_snap_lock);

    shadow_in_foreground :
    assert property (@(posedge clk) !coef_wr || mode == ModeForeground);

    // Held out of commit windows and restore checks
    shadow_write_held :
    assert property (@(posedge clk) !coef_wr || !window);

    command_held :
    assert property (@(posedge clk) !running || cmd == '0 || !was_window);

    mode_request_held :
    assert property (@(posedge clk)
        !(running && mode_req != last_mode_req) || !was_window);

    // Triggers reached
    cover property (@(posedge clk) running && registers_changed);
    cover property (@(posedge clk) cmd[CmdCommit]);
    cover property (@(posedge clk) coef_wr);
    cover property (@(posedge clk) pready && !pwrite && prdata != '0);
  end else if (Properties == "irq") begin : g_irq
    localparam int unsigned IrqWidth = IrqUpdateDone + 1;

    logic write_ok;
    logic read_ok;
    logic [ApbAddrWidth-1:0] reg_addr;
    logic [ApbDataWidth-1:0] strobed;
    logic [IrqWidth-1:0] irq_set;
    logic [IrqWidth-1:0] enable_next;

    // Reference registers, written as the register map says
    logic [IrqWidth-1:0] enable_model;
    logic [IrqWidth-1:0] status_model;
    logic [IrqWidth-1:0] last_enable;
    logic [IrqWidth-1:0] last_status;
    logic was_running;

    assign write_ok = rst_n && psel && penable && pwrite && pready && !pslverr;
    assign read_ok = rst_n && psel && penable && !pwrite && pready && !pslverr;
    assign reg_addr = {paddr[ApbAddrWidth-1:2], 2'b00};

    always_comb begin
      for (int lane = 0; lane < ApbStrbWidth; lane++) begin
        strobed[8*lane+:8] = pwdata[8*lane+:8] & {8{pstrb[lane]}};
      end
      enable_next = enable_model;
      for (int lane = 0; lane < ApbStrbWidth; lane++) begin
        for (int bit_index = 8 * lane; bit_index < 8 * lane + 8; bit_index++) begin
          if (bit_index < IrqWidth && pstrb[lane]) enable_next[bit_index] = pwdata[bit_index];
        end
      end
      enable_next &= IrqMask[IrqWidth-1:0];
      irq_set = '0;
      irq_set[IrqConvergedLsb+:NumLoops] = cal_status.converged_event;
      irq_set[IrqDivergedLsb+:NumLoops] = cal_status.diverged_event;
      irq_set[IrqRestoreError] = restore_error;
      irq_set[IrqStarved] = cal_status.starved_event;
      irq_set[IrqUpdateDone] = cal_status.update_done_event;
    end

    always_ff @(posedge clk) begin
      was_running <= rst_n;
      last_enable <= enable_model;
      last_status <= status_model;
      if (!rst_n) begin
        enable_model <= '0;
        status_model <= '0;
      end else begin
        if (write_ok && reg_addr == RegIrqEnable) enable_model <= enable_next;
        if (write_ok && reg_addr == RegIrqStatus) begin
          status_model <= (status_model & ~strobed[IrqWidth-1:0]) | irq_set;
        end else begin
          status_model <= status_model | irq_set;
        end
      end
    end

    // A read returns the register as it stood when its data was taken, one
    // cycle before it completes
    enable_read_back :
    assert property (@(posedge clk)
        !(read_ok && reg_addr == RegIrqEnable) || prdata == ApbDataWidth'(last_enable));

    status_read_back :
    assert property (@(posedge clk)
        !(read_ok && reg_addr == RegIrqStatus) || prdata == ApbDataWidth'(last_status));

    irq_follows :
    assert property (@(posedge clk)
        !(rst_n && was_running) || irq == ((last_status & last_enable) != '0));

    // Triggers reached
    cover property (@(posedge clk) read_ok && reg_addr == RegIrqEnable && prdata != '0);
    cover property (@(posedge clk)
        read_ok && reg_addr == RegIrqStatus && prdata != '0 && last_status != status_model);
    cover property (@(posedge clk) rst_n && was_running && irq);
  end else if (Properties == "wait") begin : g_wait
    localparam int unsigned AckLimit = 192;
    localparam int unsigned HoldLimit = 64;
    localparam int unsigned CountWidth = 8;

    logic hold;
    logic waiting;
    logic [CountWidth-1:0] hold_run;
    logic [CountWidth-1:0] request_run;
    logic [CountWidth-1:0] wait_run;

    assign hold = commit_busy || commit_start || restore_busy || coef_busy;
    assign waiting = rst_n && psel && penable && !pready;

    // Cycles so far of a hold, of an unanswered statistics request and of a
    // transfer's wait states, the current one included
    always_ff @(posedge clk) begin
      hold_run <= hold ? hold_run + 1'b1 : '0;
      request_run <= rst_n && stat_req && !stat_ack ? request_run + 1'b1 : '0;
      wait_run <= waiting ? wait_run + 1'b1 : '0;
    end

    // Holds clear as specified: a statistics read is acknowledged within 192
    // cycles, and the windows and bank port users leave a free cycle at least
    // every 64 cycles
    assume property (@(posedge clk) !hold || hold_run < CountWidth'(HoldLimit - 1));
    assume property (@(posedge clk) !stat_ack || stat_req);
    assume property (@(posedge clk)
        !(stat_req && !stat_ack) || request_run < CountWidth'(AckLimit - 1));

    wait_bounded :
    assert property (@(posedge clk) !waiting || wait_run < CountWidth'(AckLimit));

    // A statistics read at its longest
    cover property (@(posedge clk) pready && wait_run == CountWidth'(AckLimit));
  end else begin : g_unknown
    $error("Properties names no property set");
  end

endmodule
