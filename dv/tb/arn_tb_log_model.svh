// Violation log reference model

class arn_tb_log_model;
  virtual arn_tb_probe_if probe;

  function new(virtual arn_tb_probe_if probe);
    this.probe = probe;
  endfunction

  task run();
  endtask

  function void reset();
  endfunction
endclass
