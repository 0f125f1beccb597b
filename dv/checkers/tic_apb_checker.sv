// APB4 protocol and statistics reads at the register block's ports

module tic_apb_checker
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbDataWidth-1:0] pwdata,
    input logic [ApbStrbWidth-1:0] pstrb,
    input logic [ApbDataWidth-1:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic stat_req,
    input logic [StatIndexWidth-1:0] stat_index,
    input logic stat_ack,

    // Register outputs and sequencer status
    input logic [NumCmds-1:0] cmd,
    input logic coef_wr,
    input mode_e mode_req,
    input logic [31:0] restore_crc,
    input cal_cfg_t cal_cfg,
    input mode_e mode,
    input logic snap_lock,
    input logic commit_busy,
    input logic commit_start,
    input logic restore_busy,

    // Interrupt
    input logic [NumLoops-1:0] converged_event,
    input logic [NumLoops-1:0] diverged_event,
    input logic starved_event,
    input logic update_done_event,
    input logic restore_error,
    input logic irq
);

  default clocking @(posedge clk);
  endclocking

  logic access;
  logic waiting;
  logic setup;
  logic request_stable;
  logic [ApbAddrWidth-1:0] word_addr;
  logic stat_read;

  assign access = psel && penable;
  assign waiting = access && !pready;
  assign setup = psel && !penable;
  assign request_stable = $stable({paddr, pwrite, pstrb}) && (!pwrite || $stable(pwdata));
  assign word_addr = {paddr[ApbAddrWidth-1:2], 2'b00};
  assign stat_read = rst_n && access && !pwrite && word_addr >= RegStatBase &&
      word_addr <= RegStatEnd;

  // Completer, also while rst_n is low
  ready_in_access :
  assert property (pready |-> access)
  else $error("PREADY outside an access phase");

  ready_low_in_reset :
  assert property (!rst_n |-> !pready)
  else $error("PREADY high while rst_n is low");

  error_with_ready :
  assert property (pslverr |-> pready)
  else $error("PSLVERR outside a completing cycle");

  rdata_only_on_read :
  assert property (prdata != '0 |-> pready && !pwrite && !pslverr)
  else $error("PRDATA non-zero outside a completing read");

  response_known :
  assert property (!$isunknown({pready, pslverr, prdata}))
  else $error("PREADY, PSLVERR or PRDATA unknown");

  // A read takes its data in one access cycle and completes in the next, so
  // it never completes in its first access cycle or in the first cycle after
  // rst_n.
  read_wait_state :
  assert property (pready && !pwrite |-> $past(rst_n && access && !pwrite && !pready))
  else $error("read completed without a wait state");

  // Statistics window handshake
  stat_req_in_read :
  assert property (stat_req |-> stat_read && !pready)
  else $error("stat_rd.req outside the wait states of a statistics read");

  stat_index_decoded :
  assert property (stat_req |-> stat_index == StatIndexWidth'((word_addr - RegStatBase) >> 2))
  else $error("stat_rd.index does not match PADDR");

  stat_req_first_cycle :
  assert property (stat_read && $past(setup) |-> stat_req)
  else $error("statistics read without stat_rd.req in its first access cycle");

  stat_req_held :
  assert property (disable iff (!rst_n) stat_req && !stat_ack |=> stat_req && $stable(stat_index))
  else $error("stat_rd.req dropped or its index changed before ack");

  stat_done_after_ack :
  assert property (disable iff (!rst_n) stat_req && stat_ack |=> !stat_req && pready)
  else $error("statistics read not completed in the cycle after ack");

  stat_done_needs_ack :
  assert property (stat_read && pready |-> $past(stat_req && stat_ack))
  else $error("statistics read completed without ack");

  // Requester. A transfer in progress when rst_n falls is abandoned.
  setup_then_access :
  assume property (disable iff (!rst_n) setup |=> access)
  else $error("setup phase not followed by an access phase");

  enable_after_setup :
  assume property (disable iff (!rst_n) access |-> $past(setup) || $past(waiting))
  else $error("PENABLE without a setup cycle");

  enable_dropped_after_completion :
  assume property (disable iff (!rst_n) access && pready |=> !penable)
  else $error("PENABLE held after a completed transfer");

  request_held :
  assume property (disable iff (!rst_n) setup || waiting |=> request_stable)
  else $error("request changed before PREADY");

  // Formal twins
  //
  // The same properties are proved on the register block alone by make
  // formal (sets regs and regs_wait). The wait bound assumes that the
  // holds clear within the limits of the interface specification.
  localparam int unsigned WaitLimit = 192;
  localparam int unsigned WaitWidth = 16;

  logic write_ok;
  logic window;
  logic [WaitWidth-1:0] wait_run;

  assign write_ok = rst_n && access && pwrite && pready && !pslverr;
  assign window = commit_busy || commit_start || restore_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting) wait_run <= '0;
    else if (wait_run != '1) wait_run <= wait_run + 1'b1;
  end

  formal_registers_only_by_write :
  assert property (disable iff (!rst_n)
      $past(rst_n) && !$stable({cal_cfg, mode_req, restore_crc}) |-> $past(write_ok))
  else $error("register changed without a completed write");

  formal_command_only_by_write :
  assert property (disable iff (!rst_n) $past(rst_n) && cmd != '0 |-> $past(write_ok))
  else $error("command pulse without a completed write");

  formal_shadow_only_by_write :
  assert property (disable iff (!rst_n) coef_wr |-> write_ok)
  else $error("shadow write without a completed write");

  formal_command_one_hot :
  assert property (disable iff (!rst_n) $onehot0(cmd))
  else $error("more than one command bit");

  formal_command_spaced :
  assert property (disable iff (!rst_n) $past(rst_n) && cmd != '0 |-> $past(cmd) == '0)
  else $error("command pulses in consecutive cycles");

  formal_commit_in_foreground :
  assert property (disable iff (!rst_n) $past(rst_n) && (cmd[CmdCommit] || cmd[CmdRestore]) |->
                   $past(mode == ModeForeground && !snap_lock))
  else $error("COMMIT or RESTORE passed outside FOREGROUND or under the lock");

  formal_snapshot_unlocked :
  assert property (disable iff (!rst_n) $past(rst_n) && cmd[CmdSnapshot] |-> !$past(snap_lock))
  else $error("SNAPSHOT passed under the lock");

  formal_shadow_in_foreground :
  assert property (disable iff (!rst_n) coef_wr |-> mode == ModeForeground)
  else $error("shadow write outside FOREGROUND");

  formal_shadow_write_held :
  assert property (disable iff (!rst_n) coef_wr |-> !window)
  else $error("shadow write inside a commit window or restore check");

  formal_command_held :
  assert property (disable iff (!rst_n) $past(rst_n) && cmd != '0 |-> !$past(window))
  else $error("command completed inside a commit window or restore check");

  formal_mode_request_held :
  assert property (disable iff (!rst_n) $past(rst_n) && !$stable(mode_req) |-> !$past(window))
  else $error("MODE_REQ written inside a commit window or restore check");

  formal_wait_bounded :
  assert property (disable iff (!rst_n) waiting |-> wait_run < WaitWidth'(WaitLimit))
  else $error("transfer waited more than 192 cycles");

  // IRQ_ENABLE and IRQ_STATUS against reference registers (formal set
  // regs_irq)
  localparam int unsigned IrqWidth = IrqUpdateDone + 1;

  logic read_ok;
  logic [IrqWidth-1:0] irq_set;
  logic [IrqWidth-1:0] irq_strobed;
  logic [IrqWidth-1:0] enable_next;
  logic [IrqWidth-1:0] enable_model;
  logic [IrqWidth-1:0] status_model;

  assign read_ok = rst_n && access && !pwrite && pready && !pslverr;

  always_comb begin
    for (int bit_index = 0; bit_index < IrqWidth; bit_index++) begin
      irq_strobed[bit_index] = pwdata[bit_index] && pstrb[bit_index/8];
      enable_next[bit_index] = pstrb[bit_index/8] ? pwdata[bit_index] : enable_model[bit_index];
    end
    enable_next &= IrqMask[IrqWidth-1:0];
    irq_set = '0;
    irq_set[IrqConvergedLsb+:NumLoops] = converged_event;
    irq_set[IrqDivergedLsb+:NumLoops] = diverged_event;
    irq_set[IrqRestoreError] = restore_error;
    irq_set[IrqStarved] = starved_event;
    irq_set[IrqUpdateDone] = update_done_event;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_model <= '0;
      status_model <= '0;
    end else begin
      if (write_ok && word_addr == RegIrqEnable) enable_model <= enable_next;
      if (write_ok && word_addr == RegIrqStatus) begin
        status_model <= (status_model & ~irq_strobed) | irq_set;
      end else begin
        status_model <= status_model | irq_set;
      end
    end
  end

  formal_enable_read_back :
  assert property (disable iff (!rst_n)
      $past(rst_n) && read_ok && word_addr == RegIrqEnable |->
      prdata == ApbDataWidth'($past(enable_model)))
  else $error("IRQ_ENABLE read does not match its writes");

  formal_status_read_back :
  assert property (disable iff (!rst_n)
      $past(rst_n) && read_ok && word_addr == RegIrqStatus |->
      prdata == ApbDataWidth'($past(status_model)))
  else $error("IRQ_STATUS read does not match its events and clears");

  formal_irq_follows :
  assert property (disable iff (!rst_n)
      $past(rst_n) |-> irq == ($past(status_model & enable_model) != '0))
  else $error("irq does not follow IRQ_STATUS and IRQ_ENABLE");

endmodule
