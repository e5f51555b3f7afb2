// Data reader and response assertions, bound into aby_l1d_reader
module aby_l1d_reader_checker
  import aby_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        accept_load_hit,
    input logic                        accept_merge,
    input logic                        accept_alloc,
    input logic                        hit_full,
    input logic                        serve_read,
    input logic                        issue_read,
    input logic                        direct_write,
    input logic                        store_hit_write_now,
    input logic                        install_write,
    input logic                        fence_resp_take,
    input logic                        atomic_resp_take,
    input logic                        resp_take_reader,
    input logic                        resp_valid,
    input logic                        resp_ready,
    input logic       [DMEM_TAG_W-1:0] resp_tag,
    input mask_t                       resp_mask,
    input warp_data_t                  resp_data,
    input logic                        resp_err
);

  assert property (@(posedge clk) disable iff (!rst_n) accept_load_hit |-> !hit_full)
  else $error("hit queue pushed while full");

  // The target RAM port is written only when the server is not reading it
  assert property (@(posedge clk) disable iff (!rst_n) (accept_merge || accept_alloc) |-> !serve_read)
  else $error("target write while serving");

  assert property (@(posedge clk) disable iff (!rst_n)
    issue_read |-> !direct_write && !store_hit_write_now && !install_write)
  else $error("array read while the port is written");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fence_resp_take, atomic_resp_take, resp_take_reader}
  ))
  else $error("two responses loaded at once");

  assert property (@(posedge clk) disable iff (!rst_n)
    resp_valid && !resp_ready |=> resp_valid && $stable(
      resp_tag
  ) && $stable(
      resp_mask
  ) && $stable(
      resp_data
  ) && $stable(
      resp_err
  ))
  else $error("response changed before ready");

endmodule

bind aby_l1d_reader aby_l1d_reader_checker u_checker (.*);
