// dma_test: a DMA unit test. configure() sets the knobs before the environment is built (the
// plusargs then override them), body() is the stimulus after reset and setup, check() the
// test's own end-of-test expectations beyond the environment's (images, statuses, events).
class dma_test;
  string name;

  function new(string name);
    this.name = name;
  endfunction

  virtual function void configure(dma_cfg cfg);
  endfunction

  virtual task body(dma_env env);
    env.run_streams();
  endtask

  virtual function void check(dma_env env);
    env.rpt.check(env.done > 0, "no descriptor completed");
  endfunction
endclass
