  // DEPTH RULE
  // The model checks every round that leaves the block against the DEPTH rule
  // (see zqm_out_cycle); this prints what it checked.
  function automatic void report_depth_rule(output longint emitted, output longint dropped);
    longint permitted, emitted_slack, dropped_slack;
    zqm_depth_summary(emitted, dropped, permitted, emitted_slack, dropped_slack);
    $display("%s", $sformatf({"depth rule: %0d emitted and %0d dropped rounds checked (%0d ",
                              "dropped under the queue-full rule), smallest margins %0d and %0d ",
                              "cycles"}, emitted, dropped, permitted, emitted_slack,
                             dropped_slack));
  endfunction
