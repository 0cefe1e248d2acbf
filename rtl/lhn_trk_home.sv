module lhn_trk_home
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // tracker pool
    input  logic    [NumTrk-1:0]             pool_home_alloc,
    input  logic    [NumTrk-1:0]             lock_home_free,
    input  dir_op_e [NumTrk-1:0]             pool_home_op,
    input  logic                             pool_home_io_take,
    // the line of an i/o operation is kept by the pool
    /* verilator lint_off UNUSEDSIGNAL */
    input  io_req_t                          pool_home_io_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [NumTrk-1:0]             home_pool_slot_valid,
    output logic    [NumTrk-1:0][  WdbW-1:0] home_pool_slot,
    output logic    [NumTrk-1:0]             home_pool_full,
    output logic    [NumTrk-1:0][IoTagW-1:0] home_pool_io_tag,

    // dispositions
    input logic          dir_trk_disp_valid_d6,
    // only the outcome fields that choose the first phase are read
    /* verilator lint_off UNUSEDSIGNAL */
    input dir_trk_disp_t dir_trk_disp_d6,
    /* verilator lint_on UNUSEDSIGNAL */

    // tracker state
    input  logic     [NumTrk-1:0]           state_home_acks_done,
    input  logic     [NumTrk-1:0][     1:0] state_home_beats,
    input  logic     [NumTrk-1:0]           state_home_capture_sure,
    input  logic     [NumTrk-1:0][WdbW-1:0] state_home_slot,
    input  logic     [NumTrk-1:0]           state_home_wr_done,
    input  logic     [NumTrk-1:0]           state_home_rd_take,
    output logic     [NumTrk-1:0]           home_state_own,
    output logic     [NumTrk-1:0]           home_state_busy,
    output logic     [NumTrk-1:0]           home_state_wr_ok,
    output logic     [NumTrk-1:0]           home_state_wr_write,
    output logic     [NumTrk-1:0]           home_state_rd_ok,
    output rd_dest_e [NumTrk-1:0]           home_state_rd_dest,

    // memory interface
    input  logic                  mem_trk_sent_valid,
    input  logic       [TrkW-1:0] mem_trk_sent_trk,
    output logic                  trk_mem_fetch_valid,
    output mem_fetch_t            trk_mem_fetch,
    input  logic                  mem_trk_fetch_ready,

    // atomic unit
    output logic [NumTrk-1:0] trk_amo_send_ok,
    input  logic              amo_trk_done_valid,
    input  logic [  TrkW-1:0] amo_trk_done_trk,

    // i/o bridge commit handshake
    output logic              trk_io_ready_valid,
    output logic [IoTagW-1:0] trk_io_ready_tag,
    input  logic              io_trk_go_valid,
    input  logic [IoTagW-1:0] io_trk_go_tag,
    output logic              trk_io_done_valid,
    output logic [IoTagW-1:0] trk_io_done_tag
);

  localparam logic [1:0] BeatsAll = 2'b11;

  typedef enum logic [3:0] {
    PH_IDLE    = 4'd0,
    PH_CAPTURE = 4'd1,
    PH_FETCH   = 4'd2,
    PH_READ    = 4'd3,
    PH_FLUSH   = 4'd4,
    PH_AMO     = 4'd5,
    PH_READY   = 4'd6,
    PH_GO      = 4'd7,
    PH_WRITE   = 4'd8,
    PH_DONE    = 4'd9
  } phase_e;

  // per-tracker state
  phase_e     [NumTrk-1:0]             phase_q;
  logic       [NumTrk-1:0]             mem_wait_q;
  logic       [NumTrk-1:0]             unknown_q;
  logic       [NumTrk-1:0]             slot_valid_q;
  logic       [NumTrk-1:0][  WdbW-1:0] slot_q;
  logic       [NumTrk-1:0]             full_q;
  logic       [NumTrk-1:0][IoTagW-1:0] tag_q;

  // i/o fields of the allocation, written with the tracker a cycle later
  logic                                new_io_q;
  logic                                new_write_q;
  logic                                new_full_q;
  logic       [  WdbW-1:0]             new_slot_q;
  logic       [IoTagW-1:0]             new_tag_q;

  // kinds
  logic       [NumTrk-1:0]             is_amo;
  logic       [NumTrk-1:0]             is_io_read;
  logic       [NumTrk-1:0]             is_io_write;

  // events
  logic       [NumTrk-1:0]             record;
  logic       [NumTrk-1:0]             captured;
  logic       [NumTrk-1:0]             no_data;
  logic       [NumTrk-1:0]             sent_hit;
  logic       [NumTrk-1:0]             amo_done_hit;
  logic       [NumTrk-1:0]             go_hit;

  // fetch register
  logic       [NumTrk-1:0]             fetch_req;
  logic       [NumTrk-1:0]             fetch_grant;
  logic                                fetch_load;
  logic       [NumTrk-1:0]             fetch_owner_q;
  logic                                fetch_valid_q;
  mem_fetch_t                          fetch_q;
  mem_fetch_t                          fetch_next;
  logic       [NumTrk-1:0]             fetch_taken;

  // ready reports
  logic       [NumTrk-1:0]             ready_req;
  logic       [NumTrk-1:0]             ready_grant;
  logic                                ready_load;
  logic                                ready_valid_q;
  logic       [IoTagW-1:0]             ready_tag_q;
  logic       [IoTagW-1:0]             ready_tag_next;

  // done reports
  logic       [NumTrk-1:0]             io_done;
  logic       [IoTagW-1:0]             io_done_tag;

  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      is_amo[t] = (pool_home_op[t] == OP_AMO);
      is_io_read[t] = (pool_home_op[t] == OP_IO_READ);
      is_io_write[t] = (pool_home_op[t] == OP_IO_WRITE);
    end
  end

  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      record[t] = dir_trk_disp_valid_d6 && (dir_trk_disp_d6.disp == DISP_ACTIVE) &&
          (dir_trk_disp_d6.trk == TrkW'(t));
      captured[t] = state_home_acks_done[t] && (state_home_beats[t] == BeatsAll);
      no_data[t] = state_home_acks_done[t] && !state_home_capture_sure[t] &&
          (state_home_beats[t] == '0);
      sent_hit[t] = mem_trk_sent_valid && (mem_trk_sent_trk == TrkW'(t));
      amo_done_hit[t] = amo_trk_done_valid && (amo_trk_done_trk == TrkW'(t));
      go_hit[t] = io_trk_go_valid && (phase_q[t] == PH_GO) && (tag_q[t] == io_trk_go_tag);
      fetch_taken[t] = fetch_valid_q && mem_trk_fetch_ready && fetch_owner_q[t];
    end
  end

  assign home_state_own = is_amo | is_io_read | is_io_write;

  // i/o operation fields, kept for re-issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_io_q <= 1'b0;
      new_write_q <= 1'b0;
      new_full_q <= 1'b0;
      new_slot_q <= '0;
      new_tag_q <= '0;
    end else begin
      new_io_q <= pool_home_io_take;
      new_write_q <= pool_home_io_req.write;
      new_full_q <= pool_home_io_req.full;
      new_slot_q <= pool_home_io_req.slot;
      new_tag_q <= pool_home_io_req.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_q <= '0;
      full_q <= '0;
      tag_q <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        if (pool_home_alloc[t]) begin
          slot_valid_q[t] <= new_io_q && new_write_q;
          slot_q[t] <= new_io_q ? new_slot_q : '0;
          full_q[t] <= new_io_q && new_full_q;
          tag_q[t] <= new_io_q ? new_tag_q : '0;
        end
      end
    end
  end

  assign home_pool_slot_valid = slot_valid_q;
  assign home_pool_slot = slot_q;
  assign home_pool_full = full_q;
  assign home_pool_io_tag = tag_q;

  // phase of each atomic and i/o operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= {NumTrk{PH_IDLE}};
      mem_wait_q <= '0;
      unknown_q <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        if (pool_home_alloc[t] || lock_home_free[t]) begin
          phase_q[t] <= PH_IDLE;
          mem_wait_q[t] <= 1'b0;
          unknown_q[t] <= 1'b0;
        end else if (record[t] && home_state_own[t]) begin
          unknown_q[t]  <= (dir_trk_disp_d6.bcast == BC_FULL);
          mem_wait_q[t] <= dir_trk_disp_d6.mem_read;
          if (dir_trk_disp_d6.mem_read) begin
            phase_q[t] <= is_amo[t] ? PH_AMO : PH_DONE;
          end else if (is_amo[t] && dir_trk_disp_d6.mem_defer &&
                       (dir_trk_disp_d6.bcast != BC_FULL)) begin
            phase_q[t] <= PH_READ;
          end else if (is_io_write[t]) begin
            phase_q[t] <= PH_READY;
          end else if (dir_trk_disp_d6.data_capture) begin
            phase_q[t] <= PH_CAPTURE;
          end else begin
            phase_q[t] <= PH_DONE;
          end
        end else begin
          if (sent_hit[t]) begin
            mem_wait_q[t] <= 1'b0;
          end
          case (phase_q[t])
            PH_CAPTURE: begin
              if (is_io_write[t]) begin
                if (captured[t] || no_data[t]) begin
                  phase_q[t] <= PH_WRITE;
                end
              end else if (captured[t]) begin
                // dirty data of an unknown line is written before the i/o read goes to memory
                phase_q[t] <= (is_io_read[t] && unknown_q[t]) ? PH_FLUSH : PH_FETCH;
              end else if (no_data[t]) begin
                phase_q[t] <= is_amo[t] ? PH_READ : PH_FLUSH;
              end
            end
            PH_FETCH: begin
              if (fetch_taken[t]) begin
                phase_q[t] <= is_amo[t] ? PH_AMO : PH_DONE;
              end
            end
            PH_FLUSH: begin
              if (state_home_wr_done[t]) begin
                phase_q[t] <= PH_READ;
              end
            end
            PH_READ: begin
              if (state_home_rd_take[t]) begin
                phase_q[t] <= is_amo[t] ? PH_AMO : PH_DONE;
                mem_wait_q[t] <= 1'b1;
              end
            end
            PH_AMO: begin
              if (amo_done_hit[t]) begin
                phase_q[t] <= PH_WRITE;
              end
            end
            PH_READY: begin
              if (ready_load && ready_grant[t]) begin
                phase_q[t] <= PH_GO;
              end
            end
            PH_GO: begin
              if (go_hit[t]) begin
                phase_q[t] <= PH_CAPTURE;
              end
            end
            PH_WRITE: begin
              if (state_home_wr_done[t]) begin
                phase_q[t] <= PH_DONE;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

  // requests to the tracker state's write and read registers
  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      home_state_busy[t] = home_state_own[t] && (((phase_q[t] != PH_DONE) &&
          (phase_q[t] != PH_IDLE)) || mem_wait_q[t]);
      home_state_wr_ok[t] = home_state_own[t] && ((phase_q[t] == PH_WRITE) ||
          (phase_q[t] == PH_FLUSH));
      // the slot of a flush without data is only released
      home_state_wr_write[t] = (phase_q[t] == PH_WRITE) || (state_home_beats[t] == BeatsAll);
      home_state_rd_dest[t] = !home_state_own[t] ? RD_DEST_MESH : is_amo[t] ? RD_DEST_AMO :
          RD_DEST_IO;
    end
  end

  // a result waits for every ack, so no stale copy can be read after it
  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      home_state_rd_ok[t] = home_state_own[t] && (phase_q[t] == PH_READ) && state_home_acks_done[t];
      trk_amo_send_ok[t] = is_amo[t] && (phase_q[t] == PH_AMO) && state_home_acks_done[t];
    end
  end

  // slot fetches, one per cycle, round robin
  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      fetch_req[t] = home_state_own[t] && (phase_q[t] == PH_FETCH) && !fetch_owner_q[t];
    end
  end

  lhn_rr_arb #(
      .Width(NumTrk)
  ) u_fetch_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (fetch_req),
      .advance(fetch_load),
      .grant  (fetch_grant)
  );

  assign fetch_load = (|fetch_req) && (!fetch_valid_q || mem_trk_fetch_ready);

  always_comb begin
    fetch_next = '0;
    for (int t = 0; t < NumTrk; t++) begin
      if (fetch_grant[t]) begin
        fetch_next.slot = fetch_next.slot | state_home_slot[t];
        fetch_next.trk = fetch_next.trk | TrkW'(t);
        fetch_next.dest = rd_dest_e'(fetch_next.dest | (is_amo[t] ? RD_DEST_AMO : RD_DEST_IO));
        fetch_next.io_tag = fetch_next.io_tag | tag_q[t];
        fetch_next.release_slot = fetch_next.release_slot | is_io_read[t];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      fetch_owner_q <= '0;
      fetch_q <= '0;
    end else begin
      if (fetch_load) begin
        fetch_valid_q <= 1'b1;
        fetch_owner_q <= fetch_grant;
        fetch_q <= fetch_next;
      end else if (mem_trk_fetch_ready) begin
        fetch_valid_q <= 1'b0;
        fetch_owner_q <= '0;
      end
    end
  end

  assign trk_mem_fetch_valid = fetch_valid_q;
  assign trk_mem_fetch = fetch_q;

  // An i/o write is reported to the bridge as soon as it holds its line, so that the
  // next write of its id may issue, and commits after go once its acks and data are in.
  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      ready_req[t] = is_io_write[t] && (phase_q[t] == PH_READY);
    end
  end

  lhn_rr_arb #(
      .Width(NumTrk)
  ) u_ready_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ready_req),
      .advance(ready_load),
      .grant  (ready_grant)
  );

  assign ready_load = |ready_req;

  always_comb begin
    ready_tag_next = '0;
    for (int t = 0; t < NumTrk; t++) begin
      if (ready_grant[t]) begin
        ready_tag_next = ready_tag_next | tag_q[t];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_valid_q <= 1'b0;
      ready_tag_q   <= '0;
    end else begin
      ready_valid_q <= ready_load;
      if (ready_load) begin
        ready_tag_q <= ready_tag_next;
      end
    end
  end

  assign trk_io_ready_valid = ready_valid_q;
  assign trk_io_ready_tag   = ready_tag_q;

  // the write register hands one slot to memory per cycle
  always_comb begin
    io_done_tag = '0;
    for (int t = 0; t < NumTrk; t++) begin
      io_done[t] = is_io_write[t] && (phase_q[t] == PH_WRITE) && state_home_wr_done[t];
      if (io_done[t]) begin
        io_done_tag = io_done_tag | tag_q[t];
      end
    end
  end

  assign trk_io_done_valid = |io_done;
  assign trk_io_done_tag   = io_done_tag;

endmodule
