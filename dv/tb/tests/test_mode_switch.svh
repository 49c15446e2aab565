// ============================================================================
// test_mode_switch.svh : EMS and min-max frames back to back
// ============================================================================

// Code definition d goes to entry d. The vectors alternate between the two
// modes, first on the reference code, then across codes, and go to one ring
// in vector order with a fast memory, so each frame loads while the one
// before it decodes.
class test_mode_switch extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bxb_tb_job   list    [$];
    int unsigned switches[2][2];

    env.mem.set_profile("fast");
    env.setup(4, 4, 4, 1, 0);
    foreach (env.vectors.codes[d]) env.program_code(d, d);
    foreach (env.vectors.vecs[id]) list.push_back(env.make_job(id, 0, env.vec(id).code_def));
    run_jobs(list);
    env.check_quiet();

    // A frame whose LLR read starts before the frame ahead writes its
    // decisions was loaded while that frame decoded
    for (int i = 1; i < list.size(); i++) begin
      bxb_tb_job ahead = list[i-1];
      bxb_tb_job next = list[i];
      bit same_code = ahead.vec.code_def == next.vec.code_def;
      bit overlap = next.llr.reads_issued > 0 && ahead.dec.writes_issued > 0 &&
          next.llr.first_read_cycle < ahead.dec.first_write_cycle;
      $display("mode_switch: %s behind %s, %s code, LLR read at %0d, decisions ahead at %0d",
               next.name(), ahead.name(), same_code ? "same" : "other", next.llr.first_read_cycle,
               ahead.dec.first_write_cycle);
      if (overlap && ahead.min_max() != next.min_max()) switches[same_code][next.min_max()]++;
    end
    $display("mode_switch: overlapping switches %p (other and same code, to EMS and to min-max)",
             switches);
    foreach (switches[same_code, to_min_max]) begin
      check(switches[same_code][to_min_max] > 0, $sformatf(
            "no switch to %s on %s code loaded during the decode ahead",
            to_min_max ? "min-max" : "EMS", same_code ? "the same" : "another"));
    end
    if (switches[0][0] > 0 && switches[0][1] > 0 && switches[1][0] > 0 && switches[1][1] > 0) begin
      plan_hit[COV_MODE_SWITCH] = 1'b1;
    end
  endtask
endclass
