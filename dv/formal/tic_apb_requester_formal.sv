// APB4 requester rules, assumed by the register block's proofs

module tic_apb_requester_formal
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
    input logic pready
);

  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic pwrite;
    logic [ApbDataWidth-1:0] pwdata;
    logic [ApbStrbWidth-1:0] pstrb;
  } request_t;

  logic setup;
  logic access;
  logic waiting;
  request_t request;
  logic request_held;

  logic was_setup;
  logic was_waiting;
  logic was_completed;
  request_t last_request;

  assign setup = psel && !penable;
  assign access = psel && penable;
  assign waiting = rst_n && access && !pready;
  assign request = '{paddr: paddr, pwrite: pwrite, pwdata: pwdata, pstrb: pstrb};

  // PWDATA may change during a read
  assign request_held = request.paddr == last_request.paddr &&
      request.pwrite == last_request.pwrite && request.pstrb == last_request.pstrb &&
      (!pwrite || request.pwdata == last_request.pwdata);

  always_ff @(posedge clk) begin
    was_setup <= setup;
    was_waiting <= waiting;
    was_completed <= access && pready;
    last_request <= request;
  end

  // A transfer in progress when rst_n falls is abandoned, so after a reset
  // the requester starts again with a setup phase.
  assume property (@(posedge clk) !(rst_n && was_setup) || (access && request_held));
  assume property (@(posedge clk) !(rst_n && was_waiting) || (access && request_held));
  assume property (@(posedge clk) !access || was_setup || was_waiting);
  assume property (@(posedge clk) !was_completed || !penable);

endmodule
