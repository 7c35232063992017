// Checker attachment for the FFT unit

bind msh_fft msh_fft_chk u_fft_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .fft_enable        (fft_enable),
    .track_fft_mode    (track_fft_mode),
    .role              (role),
    .job               (job),
    .queue_valid       (queue_valid),
    .seq_fft_rd        (seq_fft_rd),
    .seq_fft_done      (seq_fft_done),
    .ce_fft_we         (ce_fft_we),
    .ce_fft_done       (ce_fft_done),
    .ce_fft_cancel     (ce_fft_cancel),
    .ft_fft_rd         (ft_fft_rd),
    .ft_fft_done       (ft_fft_done),
    .load_we_q         (load_we_q),
    .load_cancel_q     (load_cancel_q),
    .fft_seq_ready     (fft_seq_ready),
    .fft_ft_ready      (fft_ft_ready),
    .fft_engine_active (fft_engine_active),
    .engine_start      (engine_start),
    .engine_job_done   (engine_job_done),
    .engine_rd_en      (engine_rd_en),
    .engine_wr_en      (engine_wr_en),
    .result_en_q       (result_en_q),
    .result_lane_bank_q(result_lane_bank_q),
    .fft_reg_overrun   (fft_reg_overrun),
    .fft_seq_exponent  (fft_seq_exponent[0]),
    .fft_ft_exponent   (fft_ft_exponent[0])
);

bind msh_fft_memory msh_fft_memory_chk u_memory_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .role        (role),
    .ram_en      (ram_en),
    .ram_we      (ram_we),
    .engine_rd_en(engine_rd_en),
    .engine_wr_en(engine_wr_en),
    .result_en   (result_en),
    .fill_we     (fill_we),
    .load_we     (load_we),
    .cir_en      (cir_en)
);

bind msh_fft_engine msh_fft_engine_chk u_engine_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .issue    (issue),
    .lane_bank(butterfly.lane_bank),
    .out_valid(out_valid),
    .pass_done(pass_done),
    .job_done (job_done)
);
