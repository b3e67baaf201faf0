// Places of one tracker resource

module arn_formal_tracker_place #(
    parameter int unsigned Entries = 8,
    parameter int unsigned Banks = 2,
    parameter int unsigned Staged = 4,
    parameter int unsigned StagedW = $clog2(Entries),
    parameter int unsigned Retires = 2,
    localparam int unsigned EntryW = $clog2(Entries),
    localparam int unsigned BankDepth = Entries / Banks,
    localparam int unsigned CopyW = 5
) (
    input logic [Banks-1:0] listed_consistent,
    input logic [Banks-1:0][CopyW-1:0] listed_free,
    input logic [Banks-1:0][BankDepth-1:0][CopyW-1:0] listed_copies,
    input logic [Entries-1:0] owned,
    input logic [Staged-1:0] staged_valid,
    input logic [Staged-1:0][StagedW-1:0] staged_index,
    input logic [Retires-1:0] retire_valid,
    input logic [Retires-1:0][EntryW-1:0] retire_index,

    output logic consistent,
    output logic single,
    output logic [Banks-1:0] counts_add_up
);

  logic [Banks-1:0][CopyW-1:0] staged_count;
  logic [Banks-1:0][CopyW-1:0] owned_count;
  logic [Banks-1:0][CopyW-1:0] retiring_count;
  logic [Entries-1:0][CopyW-1:0] copies;
  logic [Entries-1:0] entry_single;

  // Count the entries of each bank in the output stage, the owners and the registered retires
  always_comb begin
    staged_count   = '0;
    owned_count    = '0;
    retiring_count = '0;
    for (int slot = 0; slot < Staged; slot++) begin
      staged_count[EntryW'(staged_index[slot])%Banks] =
          staged_count[EntryW'(staged_index[slot])%Banks] + CopyW'(staged_valid[slot]);
    end
    for (int index = 0; index < Entries; index++) begin
      owned_count[index%Banks] = owned_count[index%Banks] + CopyW'(owned[index]);
    end
    for (int lane = 0; lane < Retires; lane++) begin
      retiring_count[retire_index[lane]%Banks] = retiring_count[retire_index[lane]%Banks]
          + CopyW'(retire_valid[lane]);
    end
  end

  // Count the copies of each entry
  always_comb begin
    for (int index = 0; index < Entries; index++) begin
      copies[index] = listed_copies[index%Banks][index/Banks] + CopyW'(owned[index]);
      for (int slot = 0; slot < Staged; slot++) begin
        copies[index] = copies[index]
            + CopyW'(staged_valid[slot] && EntryW'(staged_index[slot]) == EntryW'(index));
      end
      for (int lane = 0; lane < Retires; lane++) begin
        copies[index] = copies[index]
            + CopyW'(retire_valid[lane] && retire_index[lane] == EntryW'(index));
      end
      entry_single[index] = copies[index] == CopyW'(1);
    end
  end

  // Keep the lists in step, place every entry once, and add up the free counts
  always_comb begin
    consistent = &listed_consistent;
    single = &entry_single;
    for (int bank = 0; bank < Banks; bank++) begin
      counts_add_up[bank] = listed_free[bank] + staged_count[bank] + owned_count[bank]
          + retiring_count[bank] == CopyW'(BankDepth);
    end
  end

endmodule
