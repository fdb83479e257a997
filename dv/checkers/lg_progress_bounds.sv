// Progress bounds of the top-level testbench
module lg_progress_bounds;
  bit fair;
  string state;
  int walk;
  int track_abort;
  int node_return;
  int orphan;

  // Bounds are set, and lg_reduce's abort check left on, in fair runs only,
  // because the unfair memory model can starve one read ID of a full port for
  // thousands of cycles
  initial begin
    fair = $test$plusargs("fair");
    if (!$value$plusargs("walk_bound=%d", walk)) walk = 1000;
    if (!$value$plusargs("track_abort_bound=%d", track_abort)) track_abort = 1000;
    if (!$value$plusargs("return_bound=%d", node_return)) node_return = 1000;
    if (!$value$plusargs("orphan_bound=%d", orphan)) orphan = 1000;
    lg_reduce_abort_pkg::enabled = fair;
    if (fair) begin
      lg_track_progress_pkg::walk_bound = walk;
      lg_track_progress_pkg::abort_bound = track_abort;
      lg_fetch_port_progress_pkg::return_bound = node_return;
      lg_fetch_port_progress_pkg::abort_bound = orphan;
    end
  end

  // Worst cases seen, for the runner's report
  final begin
    state = fair ? "on" : "off";
    $display("progress: walk=%0d track_abort=%0d node_return=%0d orphan=%0d cycles at worst, bounds %0d %0d %0d %0d %s",
             lg_track_progress_pkg::walk_worst, lg_track_progress_pkg::abort_worst,
             lg_fetch_port_progress_pkg::return_worst, lg_fetch_port_progress_pkg::abort_worst,
             walk, track_abort, node_return, orphan, state);
  end

endmodule

bind lg_top lg_progress_bounds u_progress_bounds ();

`verilator_config
// The progress checkers keep their bounds in packages of their own files, so
// that this module and the unit tests can set them
lint_off -rule DECLFILENAME -file "*/dv/checkers/lg_track_progress_sva.sv" -match "*lg_track_progress_pkg*"
lint_off -rule DECLFILENAME -file "*/dv/checkers/lg_fetch_port_progress_sva.sv" -match "*lg_fetch_port_progress_pkg*"
lint_off -rule DECLFILENAME -file "*/dv/checkers/lg_reduce_abort_sva.sv" -match "*lg_reduce_abort_pkg*"
