// Gate-level check of the synthesized tic_top in Icarus

`timescale 1ns / 10ps

module tic_gls_tb;

  localparam int NumLanes = 16;
  localparam int SampleWidth = 12;
  localparam int OutWidth = 14;
  localparam int Latency = 6;
  localparam int ResetCycles = 10;
  localparam int StreamWords = 400;
  localparam real Period = 2.778;

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrQualLevel = 12'h040;
  localparam logic [31:0] IdValue = 32'h5449_4310;
  localparam logic [31:0] QualLevelReset = 32'd1920;

  logic clk = 1'b0;
  logic rst_n;
  logic adc_valid;
  logic [NumLanes*SampleWidth-1:0] adc_data;
  logic out_valid;
  logic [NumLanes*OutWidth-1:0] out_data;
  logic rx_window;
  logic agc_step;
  logic irq;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  int errors = 0;
  int compared = 0;
  int seed = 7;
  bit checking = 1'b0;

  tic_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_data(adc_data),
      .out_valid(out_valid),
      .out_data(out_data),
      .rx_window(rx_window),
      .agc_step(agc_step),
      .irq(irq),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  always #(Period / 2) clk = ~clk;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("gls: FAIL at %0.3f ns: %s", $realtime, message);
  endtask

  // Every output known from the first cycle after reset on. Icarus 13
  // evaluates $isunknown of a concatenation wrongly here, so we test the
  // reduction XOR for x instead.
  always @(negedge clk) begin
    if (checking) begin
      if (^{out_valid, irq, pready, pslverr, prdata} === 1'bx)
        fail($sformatf("control output unknown: out_valid %b irq %b pready %b pslverr %b prdata %b",
                       out_valid, irq, pready, pslverr, prdata));
      if (^out_data === 1'bx) fail("out_data unknown");
    end
  end

  // APB transfers, inputs driven just after the rising edge
  task automatic apb_transfer(input logic write, input logic [11:0] address,
                              input logic [31:0] data, input logic [3:0] strobe,
                              output logic [31:0] read_data, output logic error);
    int waits = 0;
    #0.1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = strobe;
    @(posedge clk);
    #0.1;
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      if (++waits > 16) begin
        fail($sformatf("no PREADY for address %h", address));
        break;
      end
    end
    read_data = prdata;
    error = pslverr;
    @(posedge clk);
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read_check(input logic [11:0] address, input logic [31:0] expected);
    logic [31:0] value;
    logic error;
    apb_transfer(1'b0, address, '0, '0, value, error);
    if (error !== 1'b0) fail($sformatf("read of %h: PSLVERR %b", address, error));
    if (value !== expected) fail($sformatf("read of %h: %h, expected %h", address, value, expected));
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data, input logic [3:0] strobe);
    logic [31:0] unused_value;
    logic error;
    apb_transfer(1'b1, address, data, strobe, unused_value, error);
    if (error !== 1'b0) fail($sformatf("write of %h: PSLVERR %b", address, error));
  endtask

  // Expected output words, FREEZE with zero coefficients gives 4x
  logic expected_valid[$];
  logic [NumLanes*OutWidth-1:0] expected_data[$];

  function automatic logic [NumLanes*OutWidth-1:0] times_four(logic [NumLanes*SampleWidth-1:0] samples);
    logic [NumLanes*OutWidth-1:0] word;
    for (int lane = 0; lane < NumLanes; lane++)
      word[lane*OutWidth+:OutWidth] = {samples[lane*SampleWidth+:SampleWidth], 2'b00};
    return word;
  endfunction

  initial begin
    // Start from unknown state and unknown data
    rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_data = 'x;
    rx_window = 1'b0;
    agc_step = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    #(Period / 4);
    if (out_valid !== 1'bx || ^out_data !== 1'bx) fail("outputs known before the first clock edge, not an unknown start");

    repeat (ResetCycles) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    checking = 1'b1;
    if (out_valid !== 1'b0 || irq !== 1'b0 || out_data !== '0)
      fail("out_valid, irq and out_data are not zero at the end of reset");

    // Registers
    apb_read_check(AddrId, IdValue);
    apb_read_check(AddrQualLevel, QualLevelReset);
    apb_write(AddrQualLevel, 32'hFFFF_FF55, 4'b0001);
    apb_read_check(AddrQualLevel, (QualLevelReset & 32'hFFFF_FF00) | 32'h55);

    // Correction path with valid drops
    @(posedge clk);
    for (int word = 0; word < StreamWords + Latency; word++) begin
      #0.1;
      if (word < StreamWords) begin
        adc_valid = ($random(seed) & 7) != 0;
        for (int lane = 0; lane < NumLanes; lane++)
          adc_data[lane*SampleWidth+:SampleWidth] = $random(seed);
      end else begin
        adc_valid = 1'b0;
        adc_data = '0;
      end
      expected_valid.push_back(adc_valid);
      expected_data.push_back(adc_valid ? times_four(adc_data) : '0);
      @(negedge clk);
      if (word >= Latency) begin
        if (out_valid !== expected_valid[0] || out_data !== expected_data[0])
          fail($sformatf("word %0d: out_valid %b, expected %b, out_data %h, expected %h", word - Latency,
                         out_valid, expected_valid[0], out_data, expected_data[0]));
        void'(expected_valid.pop_front());
        void'(expected_data.pop_front());
        compared++;
      end
      @(posedge clk);
    end

    if (compared != StreamWords) fail($sformatf("%0d words compared, expected %0d", compared, StreamWords));
    if (errors == 0) $display("gls: PASS, reset from unknown state, 4 register accesses, %0d words", compared);
    else $display("gls: %0d errors", errors);
    $finish;
  end

endmodule
