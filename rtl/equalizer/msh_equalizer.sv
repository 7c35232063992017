// Equalizer: the one-tap datapath and the write-side framer run on the core reset, and the output
// FIFO with its AXI4-Stream master runs on the hardware reset alone, so a soft reset can close the
// stream cleanly. A flush closes it the same way without the reset, and in both cases the framer
// drops the rest of the symbol it was writing. In the two-branch build the estimators' streams
// come in lockstep, and a branch's terms join a symbol that its estimator opens with a weight
// above zero.

module msh_equalizer
  import msh_pkg::*;
  import msh_eq_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           out_rst_n,
    input  logic                           soft_reset,
    input  logic                           pwr_eq_flush,
    // only csi_scale is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                       cfg,
    input  msh_sym_tag_t [   ANTENNAS-1:0] ce_eq_tag,
    input  msh_eq_in_t   [   ANTENNAS-1:0] ce_eq_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [   ANTENNAS-1:0] ce_eq_valid,
    input  logic         [   ANTENNAS-1:0] ce_eq_sym_start,
    input  logic         [   ANTENNAS-1:0] ce_eq_sym_end,
    output logic                           m_axis_tvalid,
    input  logic                           m_axis_tready,
    output logic         [AXIS_DATA_W-1:0] m_axis_tdata,
    output logic         [AXIS_USER_W-1:0] m_axis_tuser,
    output logic                           m_axis_tlast,
    output logic                           eq_reg_truncate,
    output logic                           eq_pwr_busy
);

  // only the symbol tags, the index and the flags are read
  /* verilator lint_off UNUSEDSIGNAL */
  msh_sym_tag_t                      lead_tag;
  msh_eq_in_t                        lead_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [    ANTENNAS-1:0] in_term;
  logic                              in_valid;
  logic                              in_start;
  logic                              in_end;
  eq_tag_t                           in_tag;
  logic                              beat_valid;
  logic                              beat_start;
  logic                              beat_end;
  eq_tag_t                           beat_tag;
  msh_axis_data_t                    beat_data;
  logic                              beat_last;
  logic           [FIFO_COUNT_W-1:0] fifo_count;
  logic                              fifo_write;
  logic                              fifo_refused;
  logic                              fifo_cut;
  logic                              framer_truncate;
  eq_beat_t                          fifo_beat;
  logic                              output_busy;
  logic                              datapath_busy;

  // Branch terms
  if (ANTENNAS == 1) begin : g_combine

    assign lead_tag  = ce_eq_tag[0];
    assign lead_data = ce_eq_data[0];
    assign in_term   = 1'b1;
    assign in_valid  = ce_eq_valid[0];
    assign in_start  = ce_eq_sym_start[0];
    assign in_end    = ce_eq_sym_end[0];

  end else begin : g_combine

    logic [ANTENNAS-1:0] weighted_start;
    logic [ANTENNAS-1:0] open_q;
    logic [ANTENNAS-1:0] taking;
    logic [ANTENNAS-1:0] ending;

    for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch
      assign weighted_start[branch] = ce_eq_sym_start[branch]
          && (ce_eq_tag[branch].weight[branch] != '0);
    end

    // A branch is in the symbol from its weighted start to its own end. The instances start in
    // the same clock, so a start replaces the set.
    assign taking = (weighted_start != '0) ? weighted_start : open_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q <= '0;
      end else begin
        open_q <= taking & ~ce_eq_sym_end;
      end
    end

    assign ending  = open_q & ce_eq_sym_end;
    assign in_term = taking & ce_eq_valid;

    // The lowest branch in the symbol gives the tags, index and flags, which every branch shares
    always_comb begin
      lead_tag  = ce_eq_tag[0];
      lead_data = ce_eq_data[0];
      for (int branch = ANTENNAS - 1; branch >= 0; branch--) begin
        if (taking[branch]) begin
          lead_tag  = ce_eq_tag[branch];
          lead_data = ce_eq_data[branch];
        end
      end
    end

    // The symbol starts with its first weighted branch and ends with its last
    assign in_valid = in_term != '0;
    assign in_start = weighted_start != '0;
    assign in_end   = (ending != '0) && ((open_q & ~ce_eq_sym_end) == '0);

  end

  assign in_tag.frame_known  = lead_tag.frame_known;
  assign in_tag.count        = lead_tag.count;
  assign in_tag.frame        = lead_tag.frame;
  assign in_tag.sym_in_frame = lead_tag.sym_in_frame;

  msh_eq_datapath u_datapath (
      .clk      (clk),
      .rst_n    (rst_n),
      .csi_scale(cfg.csi_scale),
      .in_data  (ce_eq_data),
      .in_term  (in_term),
      .in_index (lead_data.index),
      .in_flags (lead_data.flags),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .in_start (in_start),
      .in_end   (in_end),
      .out_valid(beat_valid),
      .out_start(beat_start),
      .out_end  (beat_end),
      .out_tag  (beat_tag),
      .out_data (beat_data),
      .out_last (beat_last),
      .busy     (datapath_busy)
  );

  msh_eq_framer u_framer (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (beat_valid),
      .in_start    (beat_start),
      .in_end      (beat_end),
      .in_tag      (beat_tag),
      .in_data     (beat_data),
      .in_last     (beat_last),
      .fifo_count  (fifo_count),
      .fifo_refused(fifo_refused),
      .fifo_cut    (fifo_cut),
      .fifo_write  (fifo_write),
      .fifo_beat   (fifo_beat),
      .truncate    (framer_truncate)
  );

  msh_eq_output u_output (
      .clk            (clk),
      .out_rst_n      (out_rst_n),
      .soft_reset     (soft_reset),
      .flush          (pwr_eq_flush),
      .write          (fifo_write),
      .write_beat     (fifo_beat),
      .framer_truncate(framer_truncate),
      .count          (fifo_count),
      .write_refused  (fifo_refused),
      .cut            (fifo_cut),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tlast   (m_axis_tlast),
      .truncate       (eq_reg_truncate),
      .busy           (output_busy)
  );

  assign eq_pwr_busy = output_busy || fifo_write || datapath_busy;

endmodule
