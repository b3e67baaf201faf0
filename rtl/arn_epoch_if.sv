// Per-port epoch accounting

interface arn_epoch_if
  import arn_pkg::*;
();

  // Compared headers, one epoch
  logic [1:0] count_valid;
  logic [EPOCH_W-1:0] count_epoch;

  // Retired responses, one epoch each
  logic [1:0] uncount_valid;
  logic [1:0][EPOCH_W-1:0] uncount_epoch;
  regulator_t [1:0] uncount_regulator;

  // Epochs with outstanding requests
  logic [NUM_EPOCHS-1:0] busy;

  modport compare(output count_valid, output count_epoch);
  modport retire(output uncount_valid, output uncount_epoch, output uncount_regulator);
  modport counter(
      input count_valid,
      input count_epoch,
      input uncount_valid,
      input uncount_epoch,
      output busy
  );
  modport status(input busy);
  modport rate(input uncount_valid, input uncount_regulator);

endinterface
