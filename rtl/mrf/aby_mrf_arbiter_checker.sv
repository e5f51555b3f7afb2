// Invariants of the MRF bank arbiter, bound into aby_mrf_arbiter
module aby_mrf_arbiter_checker
  import aby_pkg::*;
  import aby_mrf_pkg::*;
#(
  parameter int unsigned HOLDERS = MRF_HOLDERS,
  parameter int unsigned SOURCES = MRF_SOURCES
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic      [6:0]                      rows_per_warp,
  input logic      [MRF_BANKS-1:0]            write_grant,
  input logic      [MRF_BANKS-1:0]            bank_read,
  input logic      [MRF_BANKS-1:0]            dbg_grant,
  input logic      [MRF_BANKS-1:0]            write_req,
  input logic      [MRF_BANKS-1:0]            read_any,
  input logic                                 write_first,
  input logic      [HOLDERS-1:0][SOURCES-1:0] req,
  input logic      [HOLDERS-1:0][SOURCES-1:0] read_grant,
  input mrf_bank_t [HOLDERS-1:0][SOURCES-1:0] hold_bank
);

  // Read rows place the beat with an OR, which needs whole beats per warp
  assert property (@(posedge clk) disable iff (!rst_n) (rows_per_warp & 7'(BEATS - 1)) == '0)
  else $error("aby_mrf: %0d rows per warp is not a multiple of the beats", rows_per_warp);

  for (genvar b = 0; b < MRF_BANKS; b++) begin : g_bank
    logic [HOLDERS*SOURCES-1:0] winners;

    always_comb begin
      for (int h = 0; h < HOLDERS; h++) begin
        for (int j = 0; j < SOURCES; j++) begin
          winners[h*SOURCES+j] = read_grant[h][j] && hold_bank[h][j] == MRF_BANK_W'(b);
        end
      end
    end

    // One access per logical bank per cycle
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {write_grant[b], bank_read[b], dbg_grant[b]}
    ) <= 1)
    else $error("aby_mrf: bank %0d granted twice", b);
    assert property (@(posedge clk) disable iff (!rst_n) $countones(winners) <= 1 &&
                     bank_read[b] == (winners != '0))
    else $error("aby_mrf: bank %0d has %0d read winners", b, $countones(winners));

    // Writes first when the queue is over half full or a read waits on a
    // queued write, reads first otherwise
    assert property (@(posedge clk) disable iff (!rst_n)
      write_req[b] && write_first |-> write_grant[b])
    else $error("aby_mrf: bank %0d withheld a write that goes first", b);
    assert property (@(posedge clk) disable iff (!rst_n)
      read_any[b] && !write_first |-> !write_grant[b] && bank_read[b])
    else $error("aby_mrf: bank %0d did not serve a read that goes first", b);
  end

  // A grant answers a request
  assert property (@(posedge clk) disable iff (!rst_n) (read_grant & ~req) == '0)
  else $error("aby_mrf: read granted without a request");

endmodule

bind aby_mrf_arbiter aby_mrf_arbiter_checker u_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .rows_per_warp(rows_per_warp),
  .write_grant  (write_grant),
  .bank_read    (bank_read),
  .dbg_grant    (dbg_grant),
  .write_req    (write_req),
  .read_any     (read_any),
  .write_first  (write_first),
  .req          (req),
  .read_grant   (read_grant),
  .hold_bank    (hold_bank)
);
