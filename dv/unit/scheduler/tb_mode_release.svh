  // A read to row 7 of bank 0 turns urgent just after R2 switches to Write for a write hit to
  // row 5 of bank 0. The read's PRE and ACT take the bank before the write's WR, so the new
  // phase can issue nothing and the mode must still leave Write. The release of the hold is
  // swept across the read's age_cap so that one run lands in that window.
  task automatic test_mode_release();
    int r;
    int w;
    int released;
    int read_wait;
    int write_wait;
    int worst;
    policy.age_cap = 12'd100;
    worst = 0;
    for (int early = 0; early < 16; early++) begin
      restart($sformatf("mode leaves a phase that cannot issue, hold released %0d cycles early",
                        early));
      open_row(0, 5);
      hold = 1'b1;
      step(2);
      push(0, 0, 7, 1, r);
      step(20);
      push(1, 0, 5, 2, w);
      step(int'(policy.age_cap) - 20 - early);
      hold = 1'b0;
      released = cycle;
      for (int i = 0; i < 1000 && !(issue_time.exists(r) && issue_time.exists(w)); i++) step();
      if (!issue_time.exists(r) || !issue_time.exists(w))
        $fatal(1, "release %0d: read %0s, write %0s after 1000 cycles, switches%s", early,
               issue_time.exists(r) ? "issued" : "waiting",
               issue_time.exists(w) ? "issued" : "waiting", switch_list(released));
      read_wait = issue_cycle[r] - released;
      write_wait = issue_cycle[w] - released;
      $display("  read %0d, write %0d cycles after the release, switches%s", read_wait,
               write_wait, switch_list(released));
      if (read_wait > worst) worst = read_wait;
      if (write_wait > worst) worst = write_wait;
      drain(2000, "release");
    end

    // the urgent owner waits for the switch limit at most, then for its own row
    if (worst > 2 * eph_sched_pkg::PrepLimit + 60)
      $fatal(1, "release: a request waited %0d cycles", worst);
    policy.age_cap = 12'd1000;
  endtask
