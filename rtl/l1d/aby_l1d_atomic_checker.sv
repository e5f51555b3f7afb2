// Atomic sequence assertions, bound into aby_l1d_atomic
module aby_l1d_atomic_checker
  import aby_pkg::*;
#(
    parameter  int unsigned SLOTS  = 4,
    localparam int unsigned MSHR_W = $clog2(L1_MSHRS),
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     start_valid,
    input logic                                     slot_free,
    input logic  [      SLOTS-1:0][LINE_ADDR_W-1:0] slot_line,
    input logic  [      SLOTS-1:0][     MSHR_W-1:0] mshr,
    input logic  [      SLOTS-1:0]                  beat_hit,
    input logic  [      SLOTS-1:0]                  b_hit,
    input logic                                     beat_valid,
    input logic                                     b_valid,
    input logic                                     apply_found,
    input mask_t                                    apply_ready,
    input logic                                     write_valid,
    input logic                                     write_sent,
    input logic                                     write_hold,
    input logic  [     SLOT_W-1:0]                  write_held,
    input logic  [   AXI_ID_W-1:0]                  write_id,
    input logic  [LINE_ADDR_W-1:0]                  write_line,
    input logic  [ LINE_WORDS-1:0][           31:0] write_data,
    input logic  [ LINE_BYTES-1:0]                  write_strobe,
    input logic  [      SLOTS-1:0][            2:0] state
);

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_WRITE = 3'd4;

  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> slot_free)
  else $error("atomic started with no free slot");

  // Busy slots hold different lines and different MSHRs
  logic clash;

  always_comb begin
    clash = 1'b0;
    for (int a = 0; a < SLOTS; a++) begin
      for (int b = a + 1; b < SLOTS; b++) begin
        if (state[a] != STATE_IDLE && state[b] != STATE_IDLE
            && (slot_line[a] == slot_line[b] || mshr[a] == mshr[b])) begin
          clash = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !clash)
  else $error("two atomic slots on one line or one MSHR");

  // Every beat and B of an atomic ID belongs to exactly one slot
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> $onehot(beat_hit))
  else $error("atomic beat for no slot");

  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> $onehot(b_hit))
  else $error("exclusive B for no slot");

  // The engine always applies at least the lowest remaining lane
  assert property (@(posedge clk) disable iff (!rst_n) apply_found |-> apply_ready != '0)
  else $error("apply pass made no progress");

  // The exclusive write keeps its slot and payload until the burst is sent
  assert property (@(posedge clk) disable iff (!rst_n) write_hold |-> state[write_held] == STATE_WRITE)
  else $error("held write slot left the write state");

  assert property (@(posedge clk) disable iff (!rst_n) write_valid && !write_sent |=> $stable(
      write_id
  ) && $stable(
      write_line
  ) && $stable(
      write_data
  ) && $stable(
      write_strobe
  ))
  else $error("exclusive write payload changed before it was sent");

endmodule

bind aby_l1d_atomic aby_l1d_atomic_checker #(.SLOTS(SLOTS)) u_checker (.*);
