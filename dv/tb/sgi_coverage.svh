// Functional cover points of the top-level tests

class sgi_coverage;
  covergroup cg_step with function sample (int kind);
    cp_kind: coverpoint kind {
      bins shift = {SK_SHIFT};
      bins capture = {SK_CAPTURE};
      bins update = {SK_UPDATE};
      bins idle = {SK_IDLE};
      bins atspeed = {SK_ATSPEED};
      bins boundary = {SK_BOUNDARY};
      bins misr = {SK_MISR};
      bins check = {SK_CHECK};
      bins end_step = {SK_END};
      bins error = {SK_ERROR};
    }
  endgroup

  covergroup cg_shift with function sample (
      int divide, int width, int mask_mode, bit fill, bit rsp, bit par
  );
    cp_divide: coverpoint divide {bins d[] = {[2 : 16]};}
    cp_width: coverpoint width {
      bins one = {1}; bins narrow = {[2 : 8]}; bins middle = {[9 : 16]}; bins wide = {[17 : 32]};
    }
    cp_mask: coverpoint mask_mode {bins m[] = {[0 : 3]};}
    cp_fill: coverpoint fill;
    cp_rsp: coverpoint rsp;
    cp_par: coverpoint par;
    x_mask_fill: cross cp_mask, cp_fill;
  endgroup

  covergroup cg_job with function sample (int mode, int outcome, int cause);
    cp_mode: coverpoint mode {bins m[] = {[0 : 2]};}
    cp_outcome: coverpoint outcome {bins o[] = {[1 : 3]};}
    // RELEASE_TIMEOUT (10) is posted on its own and never ends a job
    cp_cause: coverpoint cause {
      bins c[] = {[0 : 9], 11, 12};
    }
  endgroup

  function new();
    cg_step  = new();
    cg_shift = new();
    cg_job   = new();
  endfunction

  function void sample_job(sgi_job job);
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (i > job.pred.last_step) break;
      cg_step.sample(step.kind);
      if (step.kind == SK_SHIFT) begin
        cg_shift.sample(step.divide, step.width, step.mask_mode, step.stim_fill, step.rsp,
                        step.par);
      end
    end
    cg_job.sample(job.mode, job.outcome(), job.cause());
  endfunction

  function void report(string name);
    $display("COVER %s: steps %0.1f%%, shifts %0.1f%%, outcomes %0.1f%%", name,
             cg_step.get_coverage(), cg_shift.get_coverage(), cg_job.get_coverage());
  endfunction
endclass
