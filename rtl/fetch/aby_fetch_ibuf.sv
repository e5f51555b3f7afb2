// Two-entry instruction buffer per warp, held as a head register and the
// entry behind it, so the scheduler sees the head and its valid bit straight
// from flops. A pair is written only into an empty buffer, because fetch asks
// for two instructions only when nothing is buffered or in flight for the
// warp. A held warp keeps its youngest entry, the guess behind a control
// instruction, out of the head until fetch releases it.
module aby_fetch_ibuf
  import aby_pkg::*;
#(
    parameter int unsigned PORTS = 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic  [WARPS-1:0]      flush,
    input  logic  [WARPS-1:0]      pop,
    input  logic  [WARPS-1:0]      hold_next,
    input  logic  [PORTS-1:0]      write_valid,
    input  warp_t [PORTS-1:0]      write_warp,
    input  logic  [PORTS-1:0]      write_pair,
    input  uop_t  [PORTS-1:0][1:0] write_uop,
    output logic  [WARPS-1:0]      head_valid,
    output uop_t  [WARPS-1:0]      head,
    output logic  [WARPS-1:0][1:0] occupancy
);

  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  for (genvar w = 0; w < WARPS; w++) begin : g_warp
    logic [1:0] count;
    logic [1:0] count_next;
    logic [1:0] remaining;
    uop_t head_entry;
    uop_t second_entry;
    logic head_ready;
    logic written;
    logic [PORT_W-1:0] port;
    logic pair;

    // Port writing this warp, at most one a cycle
    always_comb begin
      written = 1'b0;
      port = '0;
      for (int p = 0; p < PORTS; p++) begin
        if (write_valid[p] && (write_warp[p] == warp_t'(w))) begin
          written = 1'b1;
          port = PORT_W'(p);
        end
      end
    end

    assign pair = write_pair[port];
    assign remaining = count - 2'(pop[w]);
    assign count_next = flush[w] ? 2'd0 : remaining + (written ? (pair ? 2'd2 : 2'd1) : 2'd0);

    // Control
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count <= '0;
        head_ready <= 1'b0;
      end else begin
        count <= count_next;
        head_ready <= (count_next != '0) && !(hold_next[w] && (count_next == 2'd1));
      end
    end

    // Storage. What stays after a pop moves up, and new instructions go behind it.
    always_ff @(posedge clk) begin
      if (remaining == 2'd1) begin
        if (pop[w]) begin
          head_entry <= second_entry;
        end
        if (written) begin
          second_entry <= write_uop[port][0];
        end
      end else if (remaining == 2'd0 && written) begin
        head_entry <= write_uop[port][0];
        if (pair) begin
          second_entry <= write_uop[port][1];
        end
      end
    end

    assign head_valid[w] = head_ready;
    assign head[w] = head_entry;
    assign occupancy[w] = count;
  end

endmodule
