// RFC data of every slot with its read ports. Each slot selects the entry of
// every read port aimed at it, and the slot results are ORed. The push stage
// reads the entry it sends a cycle after the grant, so flushes, R-stage
// pushes and victims share two read ports, all driven from registers.
module aby_rfc_data
  import aby_pkg::*;
  import aby_rfc_pkg::*;
(
    input  logic                                                         clk,
    input  logic            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0][RFC_PORTS-1:0] late_port,
    input  mask_t           [RFC_PORTS-1:0]                              late_threads,
    input  lane_data_t      [RFC_PORTS-1:0]                              late_data,
    input  rfc_slot_t       [  ISSUE_W-1:0]                              r1_read_slot,
    input  rfc_entry_mask_t [  ISSUE_W-1:0][RFC_SOURCES-1:0]             r1_read_entry,
    input  logic            [RFC_WRITES-1:0]                             push_valid,
    input  logic            [RFC_WRITES-1:0]                             push_from_entry,
    input  rfc_slot_t       [RFC_WRITES-1:0]                             push_slot,
    input  rfc_entry_t      [RFC_WRITES-1:0]                             push_entry,
    output warp_data_t      [  ISSUE_W-1:0][RFC_SOURCES-1:0]             r2_read,
    output warp_data_t      [RFC_WRITES-1:0]                             push_read
);

  localparam int unsigned ENTRIES = RFC_ENTRIES;
  localparam int unsigned SOURCES = RFC_SOURCES;
  localparam int unsigned WRITES = RFC_WRITES;
  localparam int unsigned QUEUE_READ = ISSUE_W * SOURCES;
  localparam int unsigned READS = QUEUE_READ + WRITES;

  logic [RFC_SLOTS-1:0][READS-1:0][ENTRIES-1:0] read_select;
  warp_data_t [RFC_SLOTS-1:0][READS-1:0] slot_read;
  warp_data_t [READS-1:0] read_data;

  // R1 reads only as it moves to R2, so the selects are quiet otherwise
  always_comb begin
    read_select = '0;
    for (int s = 0; s < RFC_SLOTS; s++) begin
      for (int i = 0; i < ISSUE_W; i++) begin
        for (int j = 0; j < SOURCES; j++) begin
          if (r1_read_slot[i] == rfc_slot_t'(s)) begin
            read_select[s][i*SOURCES+j] = r1_read_entry[i][j];
          end
        end
      end
      for (int q = 0; q < WRITES; q++) begin
        if (push_valid[q] && push_from_entry[q] && push_slot[q] == rfc_slot_t'(s)) begin
          read_select[s][QUEUE_READ+q][push_entry[q]] = 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_slot
    aby_rfc_slot_data #(
        .ENTRIES(ENTRIES),
        .PORTS  (RFC_PORTS),
        .READS  (READS)
    ) u_data (
        .clk          (clk),
        .write_port   (late_port[s]),
        .write_data   (late_data),
        .write_threads(late_threads),
        .read_select  (read_select[s]),
        .read_data    (slot_read[s])
    );
  end

  always_comb begin
    for (int r = 0; r < READS; r++) begin
      read_data[r] = '0;
      for (int s = 0; s < RFC_SLOTS; s++) begin
        read_data[r] = read_data[r] | slot_read[s][r];
      end
    end
    for (int i = 0; i < ISSUE_W; i++) begin
      for (int j = 0; j < SOURCES; j++) begin
        r2_read[i][j] = read_data[i*SOURCES+j];
      end
    end
    for (int q = 0; q < WRITES; q++) begin
      push_read[q] = read_data[QUEUE_READ+q];
    end
  end

endmodule
