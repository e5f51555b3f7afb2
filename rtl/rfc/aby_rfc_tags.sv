// RFC entry state (tags, masks and FIFO pointers of every slot) and the
// victim candidates of each slot. The candidates are ranked once per slot from
// flops, so the ranking runs in parallel with the W-stage match, and several
// write-back ports of one slot can take different victims in a cycle.
module aby_rfc_tags
  import aby_pkg::*;
  import aby_rfc_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  assign_valid,
    input  rfc_slot_t                                             assign_slot,
    input  rfc_entry_mask_t [RFC_SLOTS-1:0]                       entry_clear,
    input  rfc_entry_mask_t [RFC_SLOTS-1:0]                       entry_alloc,
    input  rfc_entry_mask_t [RFC_SLOTS-1:0]                       entry_written,
    input  rfc_entry_mask_t [RFC_SLOTS-1:0]                       entry_last,
    input  logic            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0][RFC_PORTS-1:0] entry_port,
    input  mask_t           [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      dead_set,
    input  logic            [RFC_SLOTS-1:0]                       fifo_move,
    input  rfc_entry_t      [RFC_SLOTS-1:0]                       fifo_next,
    input  mask_t           [RFC_PORTS-1:0]                       w_threads,
    input  reg_t            [RFC_PORTS-1:0]                       w_rd,
    input  rfc_entry_mask_t [RFC_SLOTS-1:0]                       excluded,
    output rfc_entry_mask_t [RFC_SLOTS-1:0]                       valid,
    output rfc_entry_mask_t [RFC_SLOTS-1:0]                       dirty,
    output rfc_entry_mask_t [RFC_SLOTS-1:0]                       pending,
    output reg_t            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      tag,
    output mask_t           [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      dead,
    output mask_t           [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      filled,
    output rfc_entry_mask_t [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      rank_entry,
    output logic            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      rank_found,
    output logic            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      rank_valid
);

  localparam int unsigned ENTRIES = RFC_ENTRIES;
  localparam int unsigned PORTS = RFC_PORTS;
  localparam int unsigned ORDER = 2 * ENTRIES;

  rfc_entry_t [RFC_SLOTS-1:0] fifo;

  // Valid, dirty and pending bits, FIFO pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      dirty <= '0;
      pending <= '0;
      fifo <= '0;
    end else begin
      for (int s = 0; s < RFC_SLOTS; s++) begin
        for (int k = 0; k < ENTRIES; k++) begin
          if (entry_clear[s][k]) begin
            valid[s][k]   <= 1'b0;
            pending[s][k] <= 1'b0;
          end
          if (entry_written[s][k]) begin
            dirty[s][k]   <= 1'b1;
            pending[s][k] <= !entry_last[s][k];
          end
          if (entry_alloc[s][k]) begin
            valid[s][k] <= 1'b1;
          end
        end
        if (fifo_move[s]) begin
          fifo[s] <= fifo_next[s];
        end
        if (assign_valid && assign_slot == rfc_slot_t'(s)) begin
          fifo[s] <= '0;
        end
      end
    end
  end

  // Tags and thread masks. Within a cycle a hit clears dead bits before a
  // DEAD hint sets them, and an allocation replaces everything.
  always_ff @(posedge clk) begin
    for (int s = 0; s < RFC_SLOTS; s++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        mask_t written_threads;
        written_threads = '0;
        for (int p = 0; p < PORTS; p++) begin
          if (entry_port[s][k][p]) begin
            written_threads = written_threads | w_threads[p];
            if (entry_alloc[s][k]) begin
              tag[s][k] <= w_rd[p];
            end
          end
        end
        if (entry_alloc[s][k]) begin
          dead[s][k]   <= '0;
          filled[s][k] <= written_threads;
        end else begin
          dead[s][k]   <= (dead[s][k] & ~written_threads) | dead_set[s][k];
          filled[s][k] <= filled[s][k] | written_threads;
        end
      end
    end
  end

  // Victim candidates of each slot in the order they are taken: free entries
  // from the FIFO pointer on, then valid ones from the pointer on. The
  // candidate of rank r sits where r candidates lie before it. Every entry
  // gets a rank, because the W stage skips the ones hit in its cycle.
  logic [RFC_SLOTS-1:0][ORDER-1:0] order;

  // One block per slot keeps the frontend's loop unrolling within its limit
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_victim
    always_comb begin
      logic [ORDER-1:0][ENTRIES-1:0] at_rank;
      order[s] = '0;
      for (int j = 0; j < ENTRIES; j++) begin
        for (int f = 0; f < ENTRIES; f++) begin
          order[s][j] = order[s][j] | (fifo[s] == rfc_entry_t'(f) &&
                        !excluded[s][(f+j)%ENTRIES] && !valid[s][(f+j)%ENTRIES]);
          order[s][ENTRIES+j] = order[s][ENTRIES+j] | (fifo[s] == rfc_entry_t'(f) &&
                                !excluded[s][(f+j)%ENTRIES] && valid[s][(f+j)%ENTRIES]);
        end
      end
      for (int j = 0; j < ORDER; j++) begin
        logic [ORDER-1:0] below;
        logic [RFC_COUNT_W-1:0] ahead;
        for (int v = 0; v < ORDER; v++) begin
          below[v] = v < j && order[s][v];
        end
        ahead = rfc_count_ones(below);
        for (int r = 0; r < ENTRIES; r++) begin
          at_rank[j][r] = order[s][j] && ahead == RFC_COUNT_W'(r);
        end
      end
      for (int r = 0; r < ENTRIES; r++) begin
        rank_entry[s][r] = '0;
        rank_found[s][r] = 1'b0;
        rank_valid[s][r] = 1'b0;
        for (int j = 0; j < ORDER; j++) begin
          rank_found[s][r] = rank_found[s][r] | at_rank[j][r];
          if (j >= ENTRIES) begin
            rank_valid[s][r] = rank_valid[s][r] | at_rank[j][r];
          end
          for (int f = 0; f < ENTRIES; f++) begin
            rank_entry[s][r][(f+j)%ENTRIES] = rank_entry[s][r][(f+j)%ENTRIES] |
                (at_rank[j][r] && fifo[s] == rfc_entry_t'(f));
          end
        end
      end
    end
  end

endmodule
