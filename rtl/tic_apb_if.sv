// APB4 link between the top-level ports and the register block

interface tic_apb_if;
  import tic_pkg::*;

  logic [ApbAddrWidth-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbDataWidth-1:0] pwdata;
  logic [ApbStrbWidth-1:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;

  modport requester(
      output paddr,
      output psel,
      output penable,
      output pwrite,
      output pwdata,
      output pstrb,
      output pprot,
      input prdata,
      input pready,
      input pslverr
  );

  modport completer(
      input paddr,
      input psel,
      input penable,
      input pwrite,
      input pwdata,
      input pstrb,
      input pprot,
      output prdata,
      output pready,
      output pslverr
  );

  modport monitor(
      input paddr,
      input psel,
      input penable,
      input pwrite,
      input pwdata,
      input pstrb,
      input pprot,
      input prdata,
      input pready,
      input pslverr
  );
endinterface
