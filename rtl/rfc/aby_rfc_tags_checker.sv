// Invariants of the RFC entry state, bound into aby_rfc_tags
module aby_rfc_tags_checker
  import aby_pkg::*;
  import aby_rfc_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input rfc_entry_mask_t [RFC_SLOTS-1:0]                       valid,
    input rfc_entry_mask_t [RFC_SLOTS-1:0]                       pending,
    input reg_t            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      tag,
    input mask_t           [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      dead,
    input mask_t           [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      filled,
    input rfc_entry_mask_t [RFC_SLOTS-1:0]                       dirty,
    input logic            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0][RFC_PORTS-1:0] entry_port
);

  // A register has at most one entry in its slot
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_slot
    for (genvar a = 0; a < RFC_ENTRIES; a++) begin : g_a
      for (genvar b = a + 1; b < RFC_ENTRIES; b++) begin : g_b
        assert property (@(posedge clk) disable iff (!rst_n)
          !(valid[s][a] && valid[s][b] && tag[s][a] == tag[s][b]))
        else $error("aby_rfc: slot %0d holds one register twice", s);
      end
    end
  end

  // An entry holds live threads unless later beats of its write are still to come
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_live
    for (genvar k = 0; k < RFC_ENTRIES; k++) begin : g_entry
      assert property (@(posedge clk) disable iff (!rst_n)
        valid[s][k] && !pending[s][k] |-> (filled[s][k] & ~dead[s][k]) != '0)
      else $error("aby_rfc: slot %0d entry %0d valid with no live thread", s, k);
    end
  end

  // Every valid entry is dirty, because only a write allocates
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_dirty
    assert property (@(posedge clk) disable iff (!rst_n) (valid[s] & ~dirty[s]) == '0)
    else $error("aby_rfc: slot %0d holds a clean entry", s);
  end

  // The slot data ORs the ports of an entry, so only one may write it a cycle
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_write
    for (genvar k = 0; k < RFC_ENTRIES; k++) begin : g_entry
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(entry_port[s][k]))
      else $error("aby_rfc: two ports wrote slot %0d entry %0d", s, k);
    end
  end

endmodule

bind aby_rfc_tags aby_rfc_tags_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid     (valid),
    .pending   (pending),
    .tag       (tag),
    .dead      (dead),
    .filled    (filled),
    .dirty     (dirty),
    .entry_port(entry_port)
);
