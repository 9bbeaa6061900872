// Reference cache bank assertions
module ntv_refc_serve_check
  import ntv_pkg::*;
  import ntv_refc_pkg::*;
#(
    parameter int unsigned BEAT_ROWS = 9
) (
    input logic clk,
    input logic rst_n,
    input logic prep_load,
    input logic desc_valid,
    input scoord_t origin_x,
    input logic [7:0] col_first,
    input logic pass,
    input logic [1:0] columns,
    input logic [BEAT_ROWS-1:0] row_in,
    input logic [BEAT_ROWS-1:0][1:0] phase,
    input logic [BEAT_ROWS-1:0][1:0] high,
    input logic [BEAT_ROWS-1:0][2:0] row_slot,
    input logic [COL_SLOTS-1:0][2:0] col_low,
    input way_map_t ways
);

  // Every line of a pass sits in its own bank, so one read per bank serves the pass
  logic conflict;

  always_comb begin
    conflict = 1'b0;
    for (int r1 = 0; r1 < BEAT_ROWS; r1++) begin
      for (int j1 = 0; j1 < COL_SLOTS; j1++) begin
        for (int r2 = 0; r2 < BEAT_ROWS; r2++) begin
          for (int j2 = 0; j2 < COL_SLOTS; j2++) begin
            if (row_in[r1] && row_in[r2] && ((j1 == 2) == pass) && ((j2 == 2) == pass)
                && 2'(j1) <= columns && 2'(j2) <= columns
                && {col_low[j1][0], phase[r1]} == {col_low[j2][0], phase[r2]}
                && {col_low[j1][2:1], high[r1], ways[row_slot[r1]][j1]}
                   != {col_low[j2][2:1], high[r2], ways[row_slot[r2]][j2]}) begin
              conflict = 1'b1;
            end
          end
        end
      end
    end
  end

  a_bank_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) prep_load |-> !conflict);

  // A window that starts at or left of the picture starts in block column 0
  a_left_column :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && origin_x <= 0 |-> col_first == '0);

endmodule

bind ntv_refc_serve ntv_refc_serve_check #(
    .BEAT_ROWS(BEAT_ROWS)
) u_serve_check (
    .clk(clk),
    .rst_n(rst_n),
    .prep_load(prep_load),
    .desc_valid(desc_valid),
    .origin_x(head.origin_x),
    .col_first(head.col_first),
    .pass(pass),
    .columns(head.columns),
    .row_in(row_in),
    .phase(row_phase_of),
    .high(row_high_of),
    .row_slot(row_slot),
    .col_low(col_low),
    .ways(desc.ways)
);
