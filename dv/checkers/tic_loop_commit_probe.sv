// Loop commit of the design for the harness, whose model follows it where
// snapshot walks may have delayed the update's phases

module tic_loop_commit_probe (
    input logic commit_take
);

  export "DPI-C" function tic_loop_commit_take;

  function automatic bit tic_loop_commit_take();
    return commit_take;
  endfunction

endmodule

bind tic_top tic_loop_commit_probe u_loop_commit_probe (.commit_take(loop_seq.commit_take));
