// Statistics engine to loop engine: end of accumulation, lane RAM and multiplier
//
// done is high from the cycle after the last window of an accumulation has
// been written until the next accumulation starts or TRACK is left. While
// done is high the loop may use the lane RAM port (granted in the cycle of
// the request, read data in the next cycle) and the shared multiplier
// (product two cycles after the operands).

interface tic_stat_loop_if;
  import tic_pkg::*;

  logic done;

  logic ram_req;
  logic ram_we;
  logic [LaneIdxWidth-1:0] ram_lane;
  lane_stat_t ram_wdata;
  logic ram_gnt;
  lane_stat_t ram_rdata;

  logic mul_valid;
  logic [MulWidth-1:0] mul_a;
  logic [MulWidth-1:0] mul_b;
  logic [ProductWidth-1:0] mul_product;

  modport stats(
      output done,
      input ram_req,
      input ram_we,
      input ram_lane,
      input ram_wdata,
      output ram_gnt,
      output ram_rdata,
      input mul_valid,
      input mul_a,
      input mul_b,
      output mul_product
  );

  modport loop(
      input done,
      output ram_req,
      output ram_we,
      output ram_lane,
      output ram_wdata,
      input ram_gnt,
      input ram_rdata,
      output mul_valid,
      output mul_a,
      output mul_b,
      input mul_product
  );
endinterface
