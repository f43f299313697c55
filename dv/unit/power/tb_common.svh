  // checks and waits shared by the power unit testbenches; the module declares clk, cycle and errors
  function automatic void fail(input string what);
    errors++;
    $error("tb: cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(input bit condition, input string what);
    if (!condition) fail(what);
  endfunction

  // inputs set after the wait change just past the edge, so flops and assertions agree on them
  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
    #0.1;
  endtask
