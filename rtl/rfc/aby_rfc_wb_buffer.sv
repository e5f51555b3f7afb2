// Input buffer of one RFC write-back port. The ready is the buffer's own fill
// state, so a unit's result reaches only flops in its cycle. Three places let
// a port ride out a refused W cycle without dropping its ready.
module aby_rfc_wb_buffer
  import aby_pkg::*;
  import aby_rfc_pkg::*;
#(
    parameter bit          LONG   = 1'b0,
    parameter int unsigned PLACES = 3
) (
    input  logic        clk,
    input  logic        rst_n,
           aby_wb_if.wb wb,
    input  logic        take,
    output logic        head_valid,
    output rfc_result_t head
);

  localparam int unsigned PLACE_W = $clog2(PLACES);

  typedef logic [PLACE_W-1:0] place_t;

  logic [PLACES-1:0] held_valid;
  rfc_result_t [PLACES-1:0] held;
  place_t write_place;
  place_t read_place;
  logic push;
  logic incoming_long;
  rfc_result_t incoming;

  function automatic place_t next_place(place_t place);
    return (place == place_t'(PLACES - 1)) ? '0 : place + 1'b1;
  endfunction

  assign wb.ready = !(&held_valid);
  assign push = wb.valid && wb.ready;

  // Only the load-store port reports long-latency completions
  if (LONG) begin : g_long
    assign incoming_long = wb.long_done;
  end else begin : g_short
    assign incoming_long = 1'b0;
  end

  assign incoming = '{
          warp: wb.warp,
          seq: wb.seq,
          mask: wb.mask,
          rd: wb.rd,
          rd_en: wb.rd_en,
          wr_en: wb.wr_en,
          fma_acc: wb.fma_acc,
          global_load: wb.global_load,
          beat: wb.beat,
          last: wb.last,
          long_done: incoming_long,
          data: wb.data
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid  <= '0;
      write_place <= '0;
      read_place  <= '0;
    end else begin
      if (take) begin
        held_valid[read_place] <= 1'b0;
        read_place <= next_place(read_place);
      end
      if (push) begin
        held_valid[write_place] <= 1'b1;
        write_place <= next_place(write_place);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      held[write_place] <= incoming;
    end
  end

  // A long-latency completion goes back to the unit in the cycle done
  // reports it, a cycle after W takes its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb.retire_long <= 1'b0;
    end else begin
      wb.retire_long <= take && head.last && head.long_done;
    end
  end

  always_ff @(posedge clk) begin
    if (take && head.last && head.long_done) begin
      wb.retire_warp <= head.warp;
    end
  end

  assign head_valid = held_valid[read_place];
  assign head = held[read_place];

endmodule
