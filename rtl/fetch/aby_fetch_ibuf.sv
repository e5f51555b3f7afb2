// Two-entry instruction buffer per warp. Entries are a small ring, so a pop
// only moves the read pointer and an idle warp's entries hold still. A pair
// is written only into an empty buffer, because fetch asks for two
// instructions only when nothing is buffered or in flight for the warp. A
// held warp keeps its youngest entry, the guess behind a control instruction,
// out of the head until fetch releases it.
module aby_fetch_ibuf
  import aby_pkg::*;
#(
    parameter int unsigned PORTS = 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic  [WARPS-1:0]      flush,
    input  logic  [WARPS-1:0]      pop,
    input  logic  [WARPS-1:0]      hold,
    input  logic  [PORTS-1:0]      write_valid,
    input  warp_t [PORTS-1:0]      write_warp,
    input  logic  [PORTS-1:0]      write_pair,
    input  uop_t  [PORTS-1:0][1:0] write_uop,
    output logic  [WARPS-1:0]      head_valid,
    output uop_t  [WARPS-1:0]      head,
    output logic  [WARPS-1:0][1:0] occupancy
);

  localparam int unsigned ENTRIES = 2;
  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  for (genvar w = 0; w < WARPS; w++) begin : g_warp
    logic [1:0] count;
    logic read_ptr;
    logic write_ptr;
    uop_t entry[ENTRIES];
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

    // Control
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count <= '0;
        read_ptr <= 1'b0;
        write_ptr <= 1'b0;
      end else if (flush[w]) begin
        count <= '0;
        read_ptr <= 1'b0;
        write_ptr <= 1'b0;
      end else begin
        count <= count + (written ? (pair ? 2'd2 : 2'd1) : 2'd0) - 2'(pop[w]);
        if (written && pair) begin
          read_ptr <= 1'b0;
        end else if (pop[w]) begin
          read_ptr <= !read_ptr;
        end
        if (written && pair) begin
          write_ptr <= 1'b0;
        end else if (written) begin
          write_ptr <= !write_ptr;
        end
      end
    end

    // Storage, written only when this warp receives instructions
    always_ff @(posedge clk) begin
      if (written) begin
        if (pair) begin
          entry[0] <= write_uop[port][0];
          entry[1] <= write_uop[port][1];
        end else begin
          entry[write_ptr] <= write_uop[port][0];
        end
      end
    end

    assign head_valid[w] = (count != '0) && !(hold[w] && (count == 2'd1));
    assign head[w] = entry[read_ptr];
    assign occupancy[w] = count;
  end

endmodule
