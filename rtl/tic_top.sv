// Pecos-TIADC top level
//
// Sixteen lanes of 12-bit samples enter every clock and leave corrected by
// offset, gain and skew after a fixed latency. The register block and the
// mode sequencer own the coefficient bank; the calibration side that learns
// the coefficients from the statistics tap joins here as it is built.

module tic_top
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sub-ADC array
    input logic adc_valid,
    input logic [NumLanes*SampleWidth-1:0] adc_data,

    // Corrected output
    output logic out_valid,
    output logic [NumLanes*OutWidth-1:0] out_data,

    // Radio control
    input  logic rx_window,
    input  logic agc_step,
    output logic irq,

    // APB4 completer
    input logic [ApbAddrWidth-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbDataWidth-1:0] pwdata,
    input logic [ApbStrbWidth-1:0] pstrb,
    input logic [2:0] pprot,
    output logic [ApbDataWidth-1:0] prdata,
    output logic pready,
    output logic pslverr
);

  tic_apb_if apb ();
  tic_host_if host ();
  tic_bank_if bank ();
  tic_coef_if coef ();
  tic_tap_if tap ();
  tic_stat_rd_if stat_rd ();

  cal_cfg_t cal_cfg;
  cal_status_t cal_status;

  // APB pins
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

  // Correction path
  tic_datapath u_datapath (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_data(adc_data),
      .coef(coef),
      .out_valid(out_valid),
      .out_data(out_data),
      .tap(tap)
  );

  tic_coef_bank u_coef_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .bank (bank),
      .coef (coef)
  );

  // Host side
  tic_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .host(host),
      .stat_rd(stat_rd),
      .cal_cfg(cal_cfg),
      .cal_status(cal_status),
      .irq(irq)
  );

  tic_seq u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .host (host),
      .bank (bank)
  );

  // The calibration side is not built yet, so its status reads the reset
  // values of the specification and its inputs are unused.
  assign cal_status = '0;
  assign stat_rd.ack = stat_rd.req;
  assign stat_rd.rdata = '0;

  logic unused_cal;
  assign unused_cal = ^{cal_cfg, rx_window, agc_step, tap.valid, tap.clip, tap.sample, stat_rd.index};

endmodule
