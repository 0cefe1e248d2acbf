// rst_n both clears the shadow flags and gates every property through disable iff
/* verilator lint_off SYNCASYNCNET */
module lhn_trk_home_chk
  import lhn_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic       [NumTrk-1:0]      pool_home_alloc,
    input logic       [NumTrk-1:0]      lock_home_free,
    input logic       [NumTrk-1:0]      is_amo,
    input logic       [NumTrk-1:0]      is_io_write,
    input logic       [NumTrk-1:0][1:0] state_home_beats,
    input logic       [NumTrk-1:0]      state_home_acks_done,
    input logic       [NumTrk-1:0]      state_home_wr_done,
    input logic       [NumTrk-1:0]      go_hit,
    input logic       [NumTrk-1:0]      io_done,
    input logic       [NumTrk-1:0]      trk_amo_send_ok,
    input logic                         io_trk_go_valid,
    input logic                         amo_trk_done_valid,
    input logic       [  TrkW-1:0]      amo_trk_done_trk,
    input logic                         trk_mem_fetch_valid,
    input mem_fetch_t                   trk_mem_fetch,
    input logic                         mem_trk_fetch_ready
);

  // per-tracker shadow of the commit permission and of the atomic's result
  logic [NumTrk-1:0] go_seen_q;
  logic [NumTrk-1:0] amo_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_seen_q  <= '0;
      amo_done_q <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        if (pool_home_alloc[t] || lock_home_free[t]) begin
          go_seen_q[t]  <= 1'b0;
          amo_done_q[t] <= 1'b0;
        end else begin
          if (go_hit[t]) begin
            go_seen_q[t] <= 1'b1;
          end
          if (amo_trk_done_valid && (amo_trk_done_trk == TrkW'(t))) begin
            amo_done_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  // an i/o write never hands its slot to memory before the bridge's go
  io_write_after_go :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_home_wr_done & is_io_write & ~go_seen_q) == '0);

  // nor before every ack, although go can come earlier
  io_write_after_acks :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_home_wr_done & is_io_write & ~state_home_acks_done) == '0);

  io_done_one_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(io_done));

  go_names_one_waiting_write :
  assert property (@(posedge clk) disable iff (!rst_n) io_trk_go_valid |-> $onehot(go_hit));

  // an atomic reads its slot only once the old line is complete, and writes the
  // slot to memory only after its new bytes are in
  amo_fetch_of_complete_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mem_fetch_valid && (trk_mem_fetch.dest == RD_DEST_AMO) |->
        (state_home_beats[trk_mem_fetch.trk] == 2'b11) && !trk_mem_fetch.release_slot);

  amo_write_after_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_home_wr_done & is_amo & ~amo_done_q) == '0);

  amo_result_after_acks :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_amo_send_ok & ~state_home_acks_done) == '0);

  amo_done_of_an_atomic :
  assert property (@(posedge clk) disable iff (!rst_n)
    amo_trk_done_valid |-> is_amo[amo_trk_done_trk] && !amo_done_q[amo_trk_done_trk]);

  // fetch handshake
  fetch_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mem_fetch_valid && !mem_trk_fetch_ready |=> trk_mem_fetch_valid && $stable(
      trk_mem_fetch
  ));

  fetch_io_releases :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mem_fetch_valid && (trk_mem_fetch.dest == RD_DEST_IO) |-> trk_mem_fetch.release_slot);
endmodule
/* verilator lint_on SYNCASYNCNET */

bind lhn_trk_home lhn_trk_home_chk u_trk_home_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pool_home_alloc     (pool_home_alloc),
    .lock_home_free      (lock_home_free),
    .is_amo              (is_amo),
    .is_io_write         (is_io_write),
    .state_home_beats    (state_home_beats),
    .state_home_acks_done(state_home_acks_done),
    .state_home_wr_done  (state_home_wr_done),
    .go_hit              (go_hit),
    .io_done             (io_done),
    .trk_amo_send_ok     (trk_amo_send_ok),
    .io_trk_go_valid     (io_trk_go_valid),
    .amo_trk_done_valid  (amo_trk_done_valid),
    .amo_trk_done_trk    (amo_trk_done_trk),
    .trk_mem_fetch_valid (trk_mem_fetch_valid),
    .trk_mem_fetch       (trk_mem_fetch),
    .mem_trk_fetch_ready (mem_trk_fetch_ready)
);
