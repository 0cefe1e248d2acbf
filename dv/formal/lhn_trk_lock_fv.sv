module lhn_trk_lock_fv
  import lhn_pkg::*;
#(
    parameter int unsigned Trackers = 4,
    parameter int unsigned Completions = 2,
    parameter int unsigned Lines = 2,
    parameter int unsigned IdxW = $clog2(Trackers),
    parameter int unsigned LineIdW = $clog2(Lines),
    parameter int unsigned HtagIdxW = IdxW + 1
) (
    input logic clk,
    input logic rst_n,

    // choices of the surroundings
    input logic [    IdxW-1:0] alloc_pick,
    input logic                alloc_valid,
    input logic [ LineIdW-1:0] alloc_line,
    input logic                alloc_notice,
    input logic                alloc_compack,
    input logic [    IdxW-1:0] issue_pick,
    input logic                issue_valid,
    input logic [    IdxW-1:0] finish_pick,
    input logic                finish_valid,
    input logic                port_hazard_d1,
    input logic                replay_d6,
    input logic                bdone_start,
    input logic                notice_ok_d5,
    input logic                notice_resolve_d5,
    input logic                notice_judged_d5,
    input logic [    SetW-1:0] way_set_d5,
    input logic [    WayW-1:0] way_d5,
    input logic                way_line_d5,
    input logic                compack_valid,
    input logic [HtagIdxW-1:0] compack_htag,
    input logic                bdone_valid,
    input logic [HtagIdxW-1:0] bdone_htag
);

  localparam int unsigned NumTags = 2 * Trackers;
  localparam int unsigned SeqW = 6;

  // reset in the first cycle only
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // lock ports
  logic                          hazard_d1;
  logic                          hazard_d5;
  logic [Trackers-1:0]           pool_lock_valid;
  logic [Trackers-1:0]           pool_lock_gen;
  logic [Trackers-1:0][ LaW-1:0] pool_lock_line;
  logic [Trackers-1:0]           pool_lock_alloc;
  logic [Trackers-1:0]           state_lock_finished;
  logic [Trackers-1:0]           state_lock_active;
  logic [Trackers-1:0]           pool_lock_needs_compack;
  logic [Trackers-1:0]           state_lock_bdone_pend;
  logic                          issue_valid_d1;
  logic [    IdxW-1:0]           issue_trk_d1;
  logic [     LaW-1:0]           issue_line_d1;
  logic                          issue_owned_d1;
  logic [ DirWays-1:0]           locked_ways_d2;
  logic [ DirWays-1:0]           held_ways_d2;
  logic [ DirWays-1:0][TagW-1:0] held_tags_d2;
  logic                          op_valid_d5;
  logic [    IdxW-1:0]           op_trk_d5;
  logic                          op_owned_d5;
  logic                          op_notice_d5;
  logic                          lock_held_d5;
  logic [Trackers-1:0]           notice_head_d4;
  logic [Trackers-1:0]           notice_leave;
  logic                          lock_replay_d5;
  logic                          lock_notice_d5;
  logic                          lock_resolve_d5;
  logic [Trackers-1:0]           lock_head;
  logic [Trackers-1:0]           lock_wake;
  logic [Trackers-1:0]           lock_block;
  logic [Trackers-1:0]           lock_waiting;
  logic                          lock_rel_valid;
  logic [    IdxW-1:0]           lock_rel_trk;
  logic                          lock_move_valid;
  logic [    IdxW-1:0]           lock_move_trk;
  logic [Trackers-1:0]           lock_free;
  logic                          lock_cmp_rel_valid;
  logic [HtagIdxW-1:0]           lock_cmp_rel_htag;

  lhn_trk_lock #(
      .Trackers   (Trackers),
      .Completions(Completions)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pool_lock_valid        (pool_lock_valid),
      .pool_lock_gen          (pool_lock_gen),
      .pool_lock_line         (pool_lock_line),
      .pool_lock_alloc        (pool_lock_alloc),
      .state_lock_finished    (state_lock_finished),
      .state_lock_active      (state_lock_active),
      .pool_lock_needs_compack(pool_lock_needs_compack),
      .state_lock_bdone_pend  (state_lock_bdone_pend),
      .issue_lock_valid_d1    (issue_valid_d1),
      .issue_lock_trk_d1      (issue_trk_d1),
      .issue_lock_line_d1     (issue_line_d1),
      .issue_lock_owned_d1    (issue_owned_d1),
      .trk_dir_locked_ways_d2 (locked_ways_d2),
      .trk_dir_held_ways_d2   (held_ways_d2),
      .trk_dir_held_tags_d2   (held_tags_d2),
      .issue_lock_op_valid_d5 (op_valid_d5),
      .issue_lock_op_trk_d5   (op_trk_d5),
      .issue_lock_op_owned_d5 (op_owned_d5),
      .issue_lock_op_notice_d5(op_notice_d5),
      .dir_trk_hazard_d5      (hazard_d5),
      .trk_dir_lock_held_d5   (lock_held_d5),
      .dir_trk_bi_claim_d5    (1'b0),
      .pool_lock_spare_trk    ('0),
      .lock_notice_head_d4    (notice_head_d4),
      .lock_notice_leave      (notice_leave),
      .notice_lock_ok_d5      (notice_ok_d5),
      .notice_lock_resolve_d5 (notice_resolve_d5),
      .notice_lock_judged_d5  (notice_judged_d5),
      .lock_issue_replay_d5   (lock_replay_d5),
      .lock_state_notice_d5   (lock_notice_d5),
      .lock_state_resolve_d5  (lock_resolve_d5),
      .dir_trk_way_set_d5     (way_set_d5),
      .dir_trk_way_d5         (way_d5),
      .dir_trk_way_line_d5    (way_line_d5),
      .rsp_trk_compack_valid  (compack_valid),
      .rsp_trk_compack_htag   (compack_htag),
      .snp_trk_bdone_valid    (bdone_valid),
      .snp_trk_bdone_htag     (bdone_htag),
      .lock_pool_head         (lock_head),
      .lock_pool_wake         (lock_wake),
      .lock_pool_block        (lock_block),
      .lock_pool_waiting      (lock_waiting),
      .lock_pool_rel_valid    (lock_rel_valid),
      .lock_pool_rel_trk      (lock_rel_trk),
      .lock_pool_move_valid   (lock_move_valid),
      .lock_pool_move_trk     (lock_move_trk),
      .lock_pool_free         (lock_free),
      .lock_pool_cmp_rel_valid(lock_cmp_rel_valid),
      .lock_pool_cmp_rel_htag (lock_cmp_rel_htag)
  );

  // Tracker pool of the surroundings, with Lines lines in one set. A tracker issues once
  // allocated, again when woken or replayed, and only after its previous pass has left d6. An
  // active head finishes at any time.
  logic [Trackers-1:0]              valid_q;
  logic [Trackers-1:0]              gen_q;
  logic [Trackers-1:0][LineIdW-1:0] line_q;
  logic [Trackers-1:0]              notice_q;
  logic [Trackers-1:0]              compack_q;
  logic [Trackers-1:0]              reissue_q;
  logic [Trackers-1:0]              reissue_owned_q;
  logic [Trackers-1:0]              in_flight_q;
  logic [Trackers-1:0]              active_q;
  logic [Trackers-1:0]              finished_q;
  logic [Trackers-1:0]              bdone_pend_q;
  logic [Trackers-1:0]              compack_in_q;
  logic [         5:2]              op_valid_q;
  logic [         5:2][   IdxW-1:0] op_trk_q;
  logic [         5:2]              op_owned_q;
  logic [         5:2]              op_hazard_q;

  logic                             d6_valid_q;
  logic [    IdxW-1:0]              d6_trk_q;
  logic                             d6_active_q;
  logic                             d6_replay_q;
  logic [    IdxW-1:0]              alloc_trk;
  logic [    IdxW-1:0]              issue_trk;
  logic [    IdxW-1:0]              finish_trk;
  logic                             alloc_fire;
  logic                             commit_d5;
  logic                             goes_active_d5;

  assign alloc_trk  = IdxW'(alloc_pick);
  assign issue_trk  = IdxW'(issue_pick);
  assign finish_trk = IdxW'(finish_pick);
  assign alloc_fire = alloc_valid && !valid_q[alloc_trk] && !lock_block[alloc_trk];

  always_comb begin
    pool_lock_alloc = '0;
    pool_lock_alloc[alloc_trk] = alloc_fire;
    for (int t = 0; t < Trackers; t++) begin
      pool_lock_line[t] = LaW'(line_q[t]);
    end
  end

  assign pool_lock_valid = valid_q;
  assign pool_lock_gen = gen_q;
  assign pool_lock_needs_compack = compack_q;
  assign state_lock_finished = finished_q;
  assign state_lock_active = active_q;
  assign state_lock_bdone_pend = bdone_pend_q;

  assign issue_valid_d1 = issue_valid && valid_q[issue_trk] && reissue_q[issue_trk] &&
      !in_flight_q[issue_trk];
  assign issue_trk_d1 = issue_trk;
  assign issue_line_d1 = LaW'(line_q[issue_trk]);
  assign issue_owned_d1 = reissue_owned_q[issue_trk];

  assign op_valid_d5 = op_valid_q[5];
  assign op_trk_d5 = op_trk_q[5];
  assign op_owned_d5 = op_owned_q[5];
  assign op_notice_d5 = notice_q[op_trk_q[5]];

  // The pipeline replays an operation whose set is held by one ahead of it in d2 to d5, and
  // any other for a port conflict. Every line of the proof is in one set.
  always_comb begin
    hazard_d1 = port_hazard_d1;
    for (int s = 2; s <= 5; s++) begin
      hazard_d1 |= op_valid_q[s] && !op_hazard_q[s];
    end
  end

  assign hazard_d5 = op_hazard_q[5];

  // an operation goes active in d5 as the head, by commit or because it owns its lock
  assign commit_d5 = op_valid_d5 && !hazard_d5;
  assign goes_active_d5 = commit_d5 && (op_owned_d5 || !lock_held_d5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      gen_q <= '0;
      line_q <= '0;
      notice_q <= '0;
      compack_q <= '0;
      reissue_q <= '0;
      reissue_owned_q <= '0;
      in_flight_q <= '0;
      active_q <= '0;
      finished_q <= '0;
      bdone_pend_q <= '0;
      compack_in_q <= '0;
      op_valid_q <= '0;
      op_trk_q <= '0;
      op_owned_q <= '0;
      op_hazard_q <= '0;
      d6_valid_q <= 1'b0;
      d6_trk_q <= '0;
      d6_active_q <= 1'b0;
      d6_replay_q <= 1'b0;
    end else begin
      // pipeline
      op_valid_q[2] <= issue_valid_d1;
      op_trk_q[2] <= issue_trk_d1;
      op_owned_q[2] <= issue_owned_d1;
      op_hazard_q[2] <= hazard_d1;
      for (int s = 3; s <= 5; s++) begin
        op_valid_q[s] <= op_valid_q[s-1];
        op_trk_q[s] <= op_trk_q[s-1];
        op_owned_q[s] <= op_owned_q[s-1];
        op_hazard_q[s] <= op_hazard_q[s-1];
      end
      d6_valid_q <= op_valid_d5;
      d6_trk_q <= op_trk_d5;
      d6_active_q <= goes_active_d5 && !lock_replay_d5;
      d6_replay_q <= op_valid_d5 && (hazard_d5 || lock_replay_d5);

      for (int t = 0; t < Trackers; t++) begin
        if (lock_free[t]) begin
          valid_q[t] <= 1'b0;
          active_q[t] <= 1'b0;
          finished_q[t] <= 1'b0;
        end
        if (issue_valid_d1 && (issue_trk_d1 == IdxW'(t))) begin
          in_flight_q[t] <= 1'b1;
          reissue_q[t]   <= 1'b0;
        end
        if (d6_valid_q && (d6_trk_q == IdxW'(t))) begin
          in_flight_q[t] <= 1'b0;
          if (d6_replay_q || (d6_active_q && replay_d6)) begin
            reissue_q[t] <= 1'b1;
            reissue_owned_q[t] <= lock_head[t];
          end else if (d6_active_q) begin
            active_q[t] <= 1'b1;
          end
        end
        if (lock_wake[t]) begin
          reissue_q[t] <= 1'b1;
          reissue_owned_q[t] <= 1'b1;
        end
        if (lock_resolve_d5 && (op_trk_d5 == IdxW'(t))) begin
          finished_q[t] <= 1'b1;
        end
        if (finish_valid && (finish_trk == IdxW'(t)) && active_q[t] && !finished_q[t] &&
            !in_flight_q[t] && !reissue_q[t]) begin
          finished_q[t]   <= 1'b1;
          bdone_pend_q[t] <= bdone_start;
        end
        if (bdone_valid && (bdone_htag == {gen_q[t], IdxW'(t)})) begin
          bdone_pend_q[t] <= 1'b0;
        end
        if (compack_valid && (compack_htag == {gen_q[t], IdxW'(t)})) begin
          compack_in_q[t] <= 1'b1;
        end
        if (pool_lock_alloc[t]) begin
          valid_q[t] <= 1'b1;
          gen_q[t] <= !gen_q[t];
          line_q[t] <= alloc_line;
          notice_q[t] <= alloc_notice;
          compack_q[t] <= alloc_compack && !alloc_notice;
          reissue_q[t] <= 1'b1;
          reissue_owned_q[t] <= 1'b0;
          active_q[t] <= 1'b0;
          finished_q[t] <= 1'b0;
          bdone_pend_q[t] <= 1'b0;
          compack_in_q[t] <= 1'b0;
        end
      end
    end
  end

  // home tags that completion entries hold, with their messages
  logic [ NumTags-1:0] in_cmp_q;
  logic [ NumTags-1:0] tag_compack_q;
  logic [ NumTags-1:0] tag_bdone_q;
  logic [HtagIdxW-1:0] move_tag;

  assign move_tag = {gen_q[lock_move_trk], lock_move_trk};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cmp_q <= '0;
      tag_compack_q <= '0;
      tag_bdone_q <= '0;
    end else begin
      if (lock_cmp_rel_valid) begin
        in_cmp_q[lock_cmp_rel_htag] <= 1'b0;
      end
      if (lock_move_valid) begin
        in_cmp_q[move_tag] <= 1'b1;
        tag_compack_q[move_tag] <= compack_in_q[lock_move_trk] || !compack_q[lock_move_trk] ||
            (compack_valid && (compack_htag == move_tag));
        tag_bdone_q[move_tag] <= bdone_pend_q[lock_move_trk] &&
            !(bdone_valid && (bdone_htag == move_tag));
      end
      for (int g = 0; g < NumTags; g++) begin
        if (in_cmp_q[g] && compack_valid && (compack_htag == HtagIdxW'(g))) begin
          tag_compack_q[g] <= 1'b1;
        end
        if (in_cmp_q[g] && bdone_valid && (bdone_htag == HtagIdxW'(g))) begin
          tag_bdone_q[g] <= 1'b0;
        end
      end
    end
  end

  // Choices stay within the trackers in use, and a CompAck or a delivery report comes only for
  // a tag that waits for it.
  logic compack_awaited;
  logic bdone_awaited;

  always_comb begin
    compack_awaited = 1'b0;
    bdone_awaited   = 1'b0;
    for (int t = 0; t < Trackers; t++) begin
      if ((compack_htag == {gen_q[t], IdxW'(t)}) && valid_q[t] && compack_q[t] &&
          !compack_in_q[t] && active_q[t]) begin
        compack_awaited = 1'b1;
      end
      if ((bdone_htag == {gen_q[t], IdxW'(t)}) && valid_q[t] && bdone_pend_q[t]) begin
        bdone_awaited = 1'b1;
      end
    end
    for (int g = 0; g < NumTags; g++) begin
      if (in_cmp_q[g] && (compack_htag == HtagIdxW'(g)) && !tag_compack_q[g]) begin
        compack_awaited = 1'b1;
      end
      if (in_cmp_q[g] && (bdone_htag == HtagIdxW'(g)) && tag_bdone_q[g]) begin
        bdone_awaited = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!compack_valid || compack_awaited);
      assume (!bdone_valid || bdone_awaited);
      assume (!notice_resolve_d5 || notice_ok_d5);
    end
  end

  // join order of waiting requests
  logic [    SeqW-1:0]           seq_q;
  logic [Trackers-1:0][SeqW-1:0] join_seq_q;
  logic                          join_d5;

  assign join_d5 = commit_d5 && !op_owned_d5 && lock_held_d5 && !lock_replay_d5 && !op_notice_d5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
      join_seq_q <= '0;
    end else if (join_d5) begin
      seq_q <= seq_q + 1'b1;
      join_seq_q[op_trk_d5] <= seq_q;
    end
  end

  // heads: tracker entries at the head of their chain, and completion entries
  logic dup_head;
  logic bad_next;
  logic out_of_order;
  logic cmp_dup_tag;
  logic cmp_untracked;
  logic [$clog2(Completions):0] cmp_count;
  logic [IdxW:0] tag_count;

  always_comb begin
    dup_head = 1'b0;
    cmp_dup_tag = 1'b0;
    for (int i = 0; i < Trackers; i++) begin
      if (u_dut.lk_valid_q[i] && u_dut.lk_head_q[i]) begin
        for (int j = i + 1; j < Trackers; j++) begin
          if (u_dut.lk_valid_q[j] && u_dut.lk_head_q[j] && (line_q[j] == line_q[i])) begin
            dup_head = 1'b1;
          end
        end
        for (int c = 0; c < Completions; c++) begin
          if (u_dut.cmp_valid_q[c] && (u_dut.cmp_line_q[c] == LaW'(line_q[i]))) begin
            dup_head = 1'b1;
          end
        end
      end
    end
    for (int c = 0; c < Completions; c++) begin
      for (int d = c + 1; d < Completions; d++) begin
        if (u_dut.cmp_valid_q[c] && u_dut.cmp_valid_q[d] &&
            (u_dut.cmp_line_q[c] == u_dut.cmp_line_q[d])) begin
          dup_head = 1'b1;
        end
        if (u_dut.cmp_valid_q[c] && u_dut.cmp_valid_q[d] &&
            (u_dut.cmp_htag_q[c] == u_dut.cmp_htag_q[d])) begin
          cmp_dup_tag = 1'b1;
        end
      end
    end
  end

  // a next pointer names a waiting tracker of the same line
  always_comb begin
    bad_next = 1'b0;
    for (int i = 0; i < Trackers; i++) begin
      if (u_dut.lk_valid_q[i] && !u_dut.lk_tail_q[i]) begin
        if (!u_dut.lk_valid_q[u_dut.lk_next_q[i]] ||
            u_dut.lk_head_q[u_dut.lk_next_q[i]] || (u_dut.lk_next_q[i] == IdxW'(i)) ||
            (line_q[u_dut.lk_next_q[i]] != line_q[i])) begin
          bad_next = 1'b1;
        end
      end
    end
    for (int c = 0; c < Completions; c++) begin
      if (u_dut.cmp_valid_q[c] && !u_dut.cmp_tail_q[c]) begin
        if (!u_dut.lk_valid_q[u_dut.cmp_next_q[c]] ||
            u_dut.lk_head_q[u_dut.cmp_next_q[c]] ||
            (LaW'(line_q[u_dut.cmp_next_q[c]]) != u_dut.cmp_line_q[c])) begin
          bad_next = 1'b1;
        end
      end
    end
  end

  // a request is woken only when no request of its line joined before it
  always_comb begin
    out_of_order = 1'b0;
    for (int t = 0; t < Trackers; t++) begin
      for (int u = 0; u < Trackers; u++) begin
        if (lock_wake[t] && !notice_q[t] && (u != t) && lock_waiting[u] && !lock_wake[u] &&
            !notice_q[u] && (line_q[u] == line_q[t]) &&
            (SeqW'(join_seq_q[u] - join_seq_q[t]) >= SeqW'(1 << (SeqW - 1)))) begin
          out_of_order = 1'b1;
        end
      end
    end
  end

  // every tag moved has exactly one completion entry
  always_comb begin
    cmp_untracked = 1'b0;
    cmp_count = '0;
    for (int c = 0; c < Completions; c++) begin
      if (u_dut.cmp_valid_q[c]) begin
        cmp_count = cmp_count + 1'b1;
        if (!in_cmp_q[u_dut.cmp_htag_q[c]]) begin
          cmp_untracked = 1'b1;
        end
      end
    end
    tag_count = '0;
    for (int g = 0; g < NumTags; g++) begin
      tag_count = tag_count + (IdxW + 1)'(in_cmp_q[g]);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!dup_head);
      assert (!bad_next);
      assert (!out_of_order);
      assert (!cmp_dup_tag);
      assert (!cmp_untracked);
      assert ((IdxW + 1)'(cmp_count) == tag_count);
      if (lock_cmp_rel_valid) begin
        assert (in_cmp_q[lock_cmp_rel_htag] && tag_compack_q[lock_cmp_rel_htag] &&
                !tag_bdone_q[lock_cmp_rel_htag]);
      end
      if (lock_move_valid) begin
        assert (!in_cmp_q[move_tag]);
      end
      if (lock_rel_valid) begin
        assert (finished_q[lock_rel_trk] && !bdone_pend_q[lock_rel_trk] &&
                (!compack_q[lock_rel_trk] || compack_in_q[lock_rel_trk]));
      end
      if (lock_move_valid) begin
        assert (finished_q[lock_move_trk]);
      end
    end
  end

endmodule
