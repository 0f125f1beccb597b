// Register block to statistics engine: host reads of the statistics window
//
// The register block raises req in the first access cycle of a read of a
// mapped statistics register and holds req and index until ack. ack is high
// for one cycle with the data in rdata; it may come in the cycle req rises
// for a register held in flops, and comes later for a lane RAM word. req is
// low in the cycle after ack.

interface tic_stat_rd_if;
  import tic_pkg::*;

  logic req;
  logic [StatIndexWidth-1:0] index;
  logic ack;
  logic [ApbDataWidth-1:0] rdata;

  modport regs(output req, output index, input ack, input rdata);

  modport stats(input req, input index, output ack, output rdata);
endinterface
