// Assertions of the equalizer, bound into every instance

module msh_equalizer_chk
  import msh_pkg::*;
  import msh_eq_pkg::*;
(
    input logic                             clk,
    input logic                             out_rst_n,
    input logic                             tvalid,
    input logic                             tready,
    input logic         [  AXIS_DATA_W-1:0] tdata,
    input logic         [  AXIS_USER_W-1:0] tuser,
    input logic                             tlast,
    input logic                             fifo_write,
    input logic                             fifo_write_last,
    input logic                             fifo_read,
    input logic         [ FIFO_COUNT_W-1:0] fifo_count,
    input logic         [QUEUE_COUNT_W-1:0] queue_count,
    input logic                             holding,
    // symbol framing of the FIFO
    input logic         [    SYM_CNT_W-1:0] write_count,
    input logic                             fifo_emptied,
    input logic                             output_open,
    input logic                             truncate,
    input logic                             truncate_closed,
    input logic                             framer_write,
    // cuts and refused writes
    input logic                             framer_start,
    input logic                             fifo_cut,
    input logic                             fifo_refused,
    input logic                             close_issue,
    input logic                             truncate_pending,
    input logic                             framer_truncate,
    // combiner
    input logic                             rst_n,
    input logic                             power_valid,
    input logic signed  [        POWER_W:0] power_sum,
    input logic         [     ANTENNAS-1:0] branch_start,
    input msh_sym_tag_t [     ANTENNAS-1:0] branch_tag
);

  // The combined channel power is never negative, because no weighted component has the sign
  // opposite to its estimate's
  a_power_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) power_valid |-> !power_sum[POWER_W]);

  // Branches that open a symbol together with a weight above zero open the same symbol
  logic [ANTENNAS-1:0] weighted_start;
  logic                tags_agree;

  always_comb begin
    for (int branch = 0; branch < ANTENNAS; branch++) begin
      weighted_start[branch] = branch_start[branch] && branch_tag[branch].weight[branch] != '0;
    end
    tags_agree = 1'b1;
    for (int first = 0; first < ANTENNAS; first++) begin
      for (int second = 0; second < ANTENNAS; second++) begin
        if (weighted_start[first] && weighted_start[second]
            && branch_tag[first].count != branch_tag[second].count) begin
          tags_agree = 1'b0;
        end
      end
    end
  end

  a_branch_tags_agree :
  assert property (@(posedge clk) disable iff (!rst_n) tags_agree);

  // Beat left waiting at the last clock. The clock may be gated while out_rst_n is low, so the
  // disable of a pending attempt is never sampled; the asynchronous reset clears this instead.
  logic waiting_q;

  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= tvalid && !tready;
    end
  end

  // AXI4-Stream master
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!out_rst_n) waiting_q |-> tvalid);

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!out_rst_n) waiting_q |-> $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ));

  a_no_tvalid_in_reset :
  assert property (@(posedge clk) !out_rst_n |-> !tvalid);

  a_no_tvalid_while_held :
  assert property (@(posedge clk) disable iff (!out_rst_n) holding |-> !tvalid);

  // FIFO
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!out_rst_n) fifo_count <= FIFO_COUNT_W'(FIFO_DEPTH));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      fifo_write |-> fifo_count < FIFO_COUNT_W'(FIFO_DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!out_rst_n) fifo_read |-> fifo_count != '0);

  // Only a beat with tlast may take the reserved entry
  a_reserve_kept :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      fifo_write && !fifo_write_last |-> fifo_count < FIFO_COUNT_W'(FIFO_DEPTH - 1));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH));

  // A closing beat carries nothing in tdata but its flag
  msh_axis_data_t beat;
  msh_axis_data_t beat_flag_only;

  always_comb begin
    beat = tdata;
    beat_flag_only = '0;
    beat_flag_only.truncated = 1'b1;
  end

  a_closing_beat_empty :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      tvalid && beat.truncated |-> tlast && (beat == beat_flag_only));

  // Output symbols are framed: a symbol starts at carrier 0, its carriers ascend by one under one
  // set of tags, and it ends with exactly one tlast, on its last carrier or on a closing beat
  logic                              out_open_q;
  logic                              out_closed_q;
  logic           [AXIS_INDEX_W-1:0] out_index_q;
  logic           [   SYM_CNT_W-1:0] out_count_q;
  logic                              handshake;
  msh_axis_user_t                    beat_user;

  assign handshake = tvalid && tready;
  assign beat_user = tuser;

  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      out_open_q   <= 1'b0;
      out_closed_q <= 1'b0;
      out_index_q  <= '0;
      out_count_q  <= '0;
    end else if (handshake) begin
      out_open_q   <= !tlast;
      out_closed_q <= tlast;
      out_index_q  <= beat.index;
      out_count_q  <= beat_user.count;
    end
  end

  a_symbol_first_carrier :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      handshake && !out_open_q && !beat.truncated |-> beat.index == '0);

  a_symbol_carrier_step :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      handshake && out_open_q && !beat.truncated |-> beat.index == out_index_q + 1'b1);

  a_symbol_tags_held :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      handshake && out_open_q |-> beat_user.count == out_count_q);

  // A closing beat after a tlast would be a second tlast of that symbol
  a_symbol_one_tlast :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      handshake && out_closed_q && beat.truncated |-> beat_user.count != out_count_q);

  // After a cut, or a write refused by the output stage, nothing is written until the framer
  // starts the next symbol, so the rest of the cut symbol never follows its closing beat
  logic discard_q;

  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      discard_q <= 1'b0;
    end else if (framer_start) begin
      discard_q <= 1'b0;
    end else if (fifo_cut || fifo_refused) begin
      discard_q <= 1'b1;
    end
  end

  a_cut_rest_dropped :
  assert property (@(posedge clk) disable iff (!out_rst_n) discard_q |-> !fifo_write);

  // The output's truncation event never waits behind another of its own, and every event of the
  // framer and the output is sent exactly once
  a_truncate_kept :
  assert property (@(posedge clk) disable iff (!out_rst_n) !(close_issue && truncate_pending));

  logic [1:0] truncate_owed_q;

  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      truncate_owed_q <= '0;
    end else begin
      truncate_owed_q <= truncate_owed_q + 2'(close_issue) + 2'(framer_truncate) - 2'(truncate);
    end
  end

  a_truncate_counted :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      truncate_owed_q == {1'b0, truncate_pending});

  // Symbol framing of the FIFO, also proven by formal-equalizer. The write stream is open from a
  // beat without tlast to the next beat with it, or until a cut empties the FIFO.
  logic                 write_open_q;
  logic [SYM_CNT_W-1:0] open_count_q;

  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      write_open_q <= 1'b0;
      open_count_q <= '0;
    end else if (fifo_emptied) begin
      write_open_q <= 1'b0;
    end else if (fifo_write) begin
      write_open_q <= !fifo_write_last;
      open_count_q <= write_count;
    end
  end

  a_open_room :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      write_open_q |-> fifo_count < FIFO_COUNT_W'(FIFO_DEPTH));

  a_symbol_closed :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      fifo_write && write_open_q |-> write_count == open_count_q);

  a_hold_closed :
  assert property (@(posedge clk) disable iff (!out_rst_n) holding |-> !output_open);

  // Cover points: output stalls, the FIFO filled, each kind of truncation, and cuts
  c_stall :
  cover property (@(posedge clk) disable iff (!out_rst_n) tvalid && !tready);
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!out_rst_n)
      fifo_count >= FIFO_COUNT_W'(FIFO_DEPTH - 1));
  c_truncate_closed :
  cover property (@(posedge clk) disable iff (!out_rst_n) truncate_closed);
  c_truncate_marked :
  cover property (@(posedge clk) disable iff (!out_rst_n) truncate && framer_write && !$past(
      truncate_closed
  ));
  c_truncate_unmarked :
  cover property (@(posedge clk) disable iff (!out_rst_n) truncate && !framer_write);
  c_truncated_beat_out :
  cover property (@(posedge clk) disable iff (!out_rst_n) tvalid && tready && beat.truncated);
  c_refused_outside_cut :
  cover property (@(posedge clk) disable iff (!out_rst_n) fifo_refused && !fifo_cut);

endmodule

bind msh_equalizer msh_equalizer_chk u_chk (
    .clk             (clk),
    .out_rst_n       (out_rst_n),
    .tvalid          (m_axis_tvalid),
    .tready          (m_axis_tready),
    .tdata           (m_axis_tdata),
    .tuser           (m_axis_tuser),
    .tlast           (m_axis_tlast),
    .fifo_write      (u_output.write_accept),
    .fifo_write_last (fifo_beat.last),
    .fifo_read       (u_output.read_issue),
    .fifo_count      (u_output.count_q),
    .queue_count     (u_output.queue_count_q),
    .holding         (u_output.state_q == u_output.OUT_HOLD),
    .write_count     (fifo_beat.user.count),
    .fifo_emptied    (u_output.soft_entry),
    .output_open     (u_output.open_q),
    .truncate        (eq_reg_truncate),
    .truncate_closed (u_framer.close_open),
    .framer_write    (u_framer.fifo_write),
    .framer_start    (beat_start),
    .fifo_cut        (fifo_cut),
    .fifo_refused    (fifo_refused),
    .close_issue     (u_output.close_issue),
    .truncate_pending(u_output.truncate_pending_q),
    .framer_truncate (framer_truncate),
    .rst_n           (rst_n),
    .power_valid     (u_datapath.marker_q[1].valid),
    .power_sum       (u_datapath.power_sum),
    .branch_start    (ce_eq_sym_start),
    .branch_tag      (ce_eq_tag)
);
