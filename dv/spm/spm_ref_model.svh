// spm_ref_model: the SystemVerilog face of the C++ scratchpad model (dv/model, SpmModel) over
// DPI. One step() per clock cycle with the inputs of that cycle; the grants of the cycle and
// the responses of the next cycle are then read back per port. configure() takes the
// urgent-grant limit and aging threshold of the cycle as the bank sees them: the model keeps
// the level-2-due flags and the aged flags as registers set at the cycle's edge, so a limit or
// threshold acts from the cycle after the one in which it is first applied (interconnect
// document, Per-bank arbiter, step 3 and aged[p]).
class spm_ref_model;
  spm_cfg cfg;
  chandle handle;

  function new(spm_cfg cfg);
    this.cfg = cfg;
    handle = dl_spm_model_create(int'(cfg.num_cores), int'(cfg.dma_ports), int'(cfg.num_banks),
                                 int'(cfg.bank_words), int'(cfg.num_classes));
  endfunction

  function void reset();
    dl_spm_model_reset(handle);
  endfunction

  function void configure(logic [MaxClasses-1:0][7:0] weight, logic [7:0] urgent_limit,
                          logic [7:0] aging_threshold);
    dl_spm_model_configure(handle, int'(weight[0]), int'(weight[1]), int'(weight[2]),
                           int'(weight[3]), int'(urgent_limit), int'(aging_threshold));
  endfunction

  function void request(int unsigned port, bit valid, dl_pkg::dl_spm_req_t req, bit cancel);
    dl_spm_model_request(handle, int'(port), valid, int'(req.req.addr), req.req.we,
                         int'(req.req.be), int'(req.req.wdata), int'(req.req.amo),
                         int'(req.qos_class), cancel);
  endfunction

  function void resv_clear(logic [dl_pkg::MaxCores-1:0] mask);
    dl_spm_model_resv_clear(handle, int'(mask));
  endfunction

  function void step();
    dl_spm_model_step(handle);
  endfunction

  function bit granted(int unsigned port);
    return dl_spm_model_granted(handle, int'(port));
  endfunction

  // The response that the port shows in the next cycle; checked is 0 where its data are
  // undefined (cancelled access, word of unknown contents).
  function bit response(int unsigned port, output logic [31:0] rdata, output bit checked);
    int data;
    bit valid;
    valid = dl_spm_model_response(handle, int'(port), data, checked);
    rdata = 32'(data);
    return valid;
  endfunction

  // Contents of a word; returns 0 if the word is not known.
  function bit word(int unsigned index, output logic [31:0] data);
    int value;
    bit known;
    known = dl_spm_model_word(handle, int'(index), value);
    data = 32'(value);
    return known;
  endfunction

  function bit reservation(int unsigned core, output int unsigned word);
    int w;
    bit valid;
    valid = dl_spm_model_reservation(handle, int'(core), w);
    word = w;
    return valid;
  endfunction

  function bit bank_busy(int unsigned bank);
    return dl_spm_model_bank_busy(handle, int'(bank));
  endfunction

  function string describe_bank(int unsigned bank);
    return dl_spm_model_describe_bank(handle, int'(bank));
  endfunction

  function int unsigned wait_count(int unsigned port);
    return dl_spm_model_wait(handle, int'(port));
  endfunction
endclass
