// APB4 protocol at the register block's completer port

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
    input logic pslverr
);

  default clocking @(posedge clk);
  endclocking

  logic access;
  logic waiting;
  logic setup;
  logic request_stable;

  assign access = psel && penable;
  assign waiting = access && !pready;
  assign setup = psel && !penable;
  assign request_stable = $stable({paddr, pwrite, pwdata, pstrb});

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

endmodule
