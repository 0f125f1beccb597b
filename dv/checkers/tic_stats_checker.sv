// Statistics engine: lane RAM port, shared multiplier, windows and host reads

module tic_stats_checker
  import tic_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic track,
    input logic window_start,
    input logic mul_busy,
    input logic mul_active,
    input logic ram_start,
    input logic ram_busy,
    input logic ram_active,
    input logic slot_first,
    input logic engine_read,
    input logic engine_write,
    input logic engine_port,
    input logic loop_port,
    input logic host_port,
    input logic loop_mul,
    input logic window_done,
    input logic [WindowCountWidth-1:0] window_count,
    input logic ram_ce,
    input logic ram_we,
    input logic done,
    input logic loop_ram_req,
    input logic loop_mul_valid,
    input logic stat_req,
    input logic [StatIndexWidth-1:0] stat_index,
    input logic stat_ack,
    input logic host_issued
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned WindowCycles = 2 + WindowProducts;  // T to T+33
  localparam int unsigned InFlightMax = 2;

  logic [WindowCountWidth-1:0] arrived;
  logic [WindowCountWidth-1:0] in_flight;

  // Windows handed over since the accumulation started, against windows
  // written to the lane RAM
  always_ff @(posedge clk) begin
    if (!rst_n || restart) arrived <= '0;
    else if (window_start) arrived <= arrived + 1'b1;
  end

  assign in_flight = arrived - window_count;

  // Lane RAM port
  one_port_user :
  assert property ($onehot0({engine_port, loop_port, host_port}))
  else $error("two requests on the lane RAM port in one cycle");

  port_enable :
  assert property (ram_ce == (engine_port || loop_port || host_port) && (ram_ce || !ram_we))
  else $error("lane RAM enable does not follow its users");

  engine_slots :
  assert property (engine_port |-> (engine_write ? ram_we : engine_read && !ram_we))
  else $error("engine slot neither one read nor one write");

  first_window_no_read :
  assert property (ram_busy && slot_first |-> !engine_read)
  else $error("first window of an accumulation read the lane RAM");

  // Every kept window is accumulated, in time and none twice
  window_written :
  assert property (window_start && !restart ##1 !restart [* (WindowCycles - 1)] |-> window_done)
  else $error("window not written 33 cycles after it arrived");

  windows_accounted :
  assert property (window_count <= arrived && in_flight <= WindowCountWidth'(InFlightMax))
  else $error("windows written do not match windows handed over");

  multiplier_phase_free :
  assert property (window_start |-> !mul_active)
  else $error("window arrived while the multiplier was still busy");

  ram_phase_free :
  assert property (ram_start |-> !ram_active)
  else $error("window reached the lane RAM while the last one was still being written");

  // Shared multiplier
  one_multiplier_user :
  assert property (!(mul_busy && loop_mul))
  else $error("window engine and loop engine on the multiplier in one cycle");

  loop_only_when_done :
  assert property ((loop_ram_req || loop_mul_valid) && !done |-> !loop_port && !loop_mul)
  else $error("loop engine served before the accumulation was done");

  done_means_idle :
  assert property (done |-> !mul_busy && !ram_busy && track)
  else $error("accumulation done while a window is in flight or outside TRACK");

  // Host reads of the statistics window. The completer acknowledges only a
  // pending request, once, and a lane RAM word one cycle after its read.
  ack_only_on_request :
  assert property (stat_ack |-> stat_req)
  else $error("statistics ack without a request");

  single_ack :
  assert property (stat_ack |=> !stat_ack)
  else $error("two statistics acks for one request");

  ram_ack_after_read :
  assert property (host_issued |-> $past(host_port && ram_ce && !ram_we) && stat_ack)
  else $error("lane RAM word acknowledged without its read");

  request_held :
  assume property (stat_req && !stat_ack |=> stat_req && $stable(stat_index))
  else $error("statistics request dropped or changed before its ack");

  request_dropped_after_ack :
  assume property (stat_ack |=> !stat_req)
  else $error("statistics request still high after its ack");

  back_to_back_windows :
  cover property (window_done ##1 ram_start);

  host_read_served :
  cover property (host_port);

endmodule
