// Owner tracking of one resource

module arn_owner_track #(
    parameter  int unsigned Entries = 8,
    parameter  int unsigned Takes   = 2,
    parameter  int unsigned Frees   = 2,
    parameter  int unsigned TakeW   = $clog2(Entries),
    localparam int unsigned EntryW  = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,
    input logic [Takes-1:0] take_valid,
    input logic [Takes-1:0][TakeW-1:0] take_index,
    input logic [Frees-1:0] free_valid,
    input logic [Frees-1:0][EntryW-1:0] free_index,
    output logic [Entries-1:0] owned,
    output logic [Takes-1:0] take_legal,
    output logic [Frees-1:0] free_legal,
    output logic takes_distinct,
    output logic frees_distinct
);

  // Free, then take
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      for (int event_index = 0; event_index < Frees; event_index++) begin
        if (free_valid[event_index]) begin
          owned[free_index[event_index]] <= 1'b0;
        end
      end
      for (int event_index = 0; event_index < Takes; event_index++) begin
        if (take_valid[event_index]) begin
          owned[EntryW'(take_index[event_index])] <= 1'b1;
        end
      end
    end
  end

  // Check event legality
  always_comb begin
    for (int event_index = 0; event_index < Takes; event_index++) begin
      take_legal[event_index] = !take_valid[event_index]
          || !owned[EntryW'(take_index[event_index])];
    end
    for (int event_index = 0; event_index < Frees; event_index++) begin
      free_legal[event_index] = !free_valid[event_index] || owned[free_index[event_index]];
    end
  end

  // Compare a take index whole, because it can be wider than an entry number
  always_comb begin
    takes_distinct = 1'b1;
    for (int first = 0; first < Takes; first++) begin
      for (int second = first + 1; second < Takes; second++) begin
        if (take_valid[first] && take_valid[second]
            && take_index[first] == take_index[second]) begin
          takes_distinct = 1'b0;
        end
      end
    end

    frees_distinct = 1'b1;
    for (int first = 0; first < Frees; first++) begin
      for (int second = first + 1; second < Frees; second++) begin
        if (free_valid[first] && free_valid[second]
            && free_index[first] == free_index[second]) begin
          frees_distinct = 1'b0;
        end
      end
    end
  end

endmodule
