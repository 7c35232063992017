// APB4 register file of the receiver, with its settings, status, event counters and map memories.
// Each transfer is registered in its setup cycle and decoded from those flops in the access cycle.
// Registers answer in the first access cycle and maps after a short wait for their memory, and a
// refused transfer answers at once with PSLVERR and changes nothing.
module msh_regfile
  import msh_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    // APB4 slave
    input  logic                                              psel,
    input  logic                                              penable,
    input  logic                                              pwrite,
    // Bits 1:0 of the byte address select no register.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [    APB_ADDR_W-1:0]             paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [    APB_DATA_W-1:0]             pwdata,
    input  logic             [               3:0]             pstrb,
    // The block makes no secure or privileged distinction.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [               2:0]             pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                              pready,
    output logic             [    APB_DATA_W-1:0]             prdata,
    output logic                                              pslverr,
    // symbol timing
    input  logic                                              sym_boundary,
    input  logic                                              rx_stopped,
    input  logic                                              track_reg_attempt,
    // settings and control
    output msh_cfg_t                                          cfg,
    output msh_branch_mask_t                                  reg_track_branch_enable,
    output logic                                              soft_reset,
    output logic                                              sleep_request,
    output logic                                              wake_request,
    output logic                                              irq,
    // status and events
    input  msh_status_t                                       status,
    input  msh_event_t                                        events,
    // continual-pilot map
    input  logic             [ CP_MAP_ADDR_W-1:0]             seq_map_cp_addr,
    output logic             [     CAR_IDX_W-1:0]             map_seq_cp_data,
    input  logic             [ CP_MAP_ADDR_W-1:0]             track_map_cp_addr,
    output logic             [     CAR_IDX_W-1:0]             map_track_cp_data,
    // TPS carrier map
    input  logic             [TPS_MAP_ADDR_W-1:0]             seq_map_tps_addr,
    output logic             [     CAR_IDX_W-1:0]             map_seq_tps_data,
    input  logic             [TPS_MAP_ADDR_W-1:0]             track_map_tps_addr,
    output logic             [     CAR_IDX_W-1:0]             map_track_tps_data,
    // Wiener coefficients
    input  logic             [ WIENER_ADDR_W-1:0]             ce_map_wiener_addr,
    output logic             [        COEF_W-1:0]             map_ce_wiener_data,
    // prefilter coefficients
    output logic             [PREFILTER_TAPS-1:0][COEF_W-1:0] map_rsmp_coef
);

  logic                  out_of_reset_q;
  logic [APB_ADDR_W-1:0] word_addr_q;
  logic                  write_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic [           3:0] strb_q;
  logic                  decoded_q;
  logic                  apb_access;
  logic                  cfg_hit;
  logic                  cfg_refused;
  logic [APB_DATA_W-1:0] cfg_rdata;
  logic                  events_hit;
  logic [APB_DATA_W-1:0] events_rdata;
  logic                  status_hit;
  logic [APB_DATA_W-1:0] status_rdata;
  logic                  maps_hit;
  logic                  maps_refused;
  logic                  maps_ready;
  logic [APB_DATA_W-1:0] maps_rdata;
  logic                  wiener_bank;
  logic                  wiener_swap_pending;
  logic                  decode_hit;
  logic                  write_refused;
  logic                  access_error;
  logic                  register_done;
  logic                  register_write;
  logic                  register_read;

  // no transfer completes in reset or in the clock it ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Setup-cycle address, direction and data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_q   <= 1'b0;
      word_addr_q <= '0;
      write_q     <= 1'b0;
      wdata_q     <= '0;
      strb_q      <= '0;
    end else if (psel && !decoded_q) begin
      decoded_q   <= 1'b1;
      word_addr_q <= {paddr[APB_ADDR_W-1:2], 2'b00};
      write_q     <= pwrite;
      wdata_q     <= pwdata;
      strb_q      <= pstrb;
    end else if (!psel || pready) begin
      decoded_q <= 1'b0;
    end
  end

  assign apb_access = psel && penable && out_of_reset_q && decoded_q;

  // transfer outcome
  assign decode_hit = cfg_hit | events_hit | status_hit | maps_hit;
  assign write_refused = (cfg_hit & cfg_refused) | status_hit | (maps_hit & maps_refused);
  assign access_error = !decode_hit || (write_q && write_refused);
  assign register_done = apb_access && !maps_hit && !access_error;
  assign register_write = register_done && write_q;
  assign register_read = register_done && !write_q;

  assign pready = (apb_access && (access_error || !maps_hit)) || maps_ready;
  assign pslverr = apb_access && access_error;
  assign prdata = maps_ready ? maps_rdata : (cfg_rdata | events_rdata | status_rdata);

  msh_regfile_cfg u_cfg (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_addr               (word_addr_q),
      .apb_wdata              (wdata_q),
      .apb_strb               (strb_q),
      .apb_write_commit       (register_write),
      .decode_hit             (cfg_hit),
      .write_refused          (cfg_refused),
      .read_data              (cfg_rdata),
      .sym_boundary           (sym_boundary),
      .rx_stopped             (rx_stopped),
      .track_reg_attempt      (track_reg_attempt),
      .cfg                    (cfg),
      .reg_track_branch_enable(reg_track_branch_enable),
      .soft_reset             (soft_reset),
      .sleep_request          (sleep_request),
      .wake_request           (wake_request),
      .wiener_bank            (wiener_bank),
      .wiener_swap_pending    (wiener_swap_pending)
  );

  msh_regfile_events u_events (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_addr        (word_addr_q),
      .apb_wdata       (wdata_q[EVENT_COUNT-1:0]),
      .apb_strb        (strb_q[EVENT_COUNT/8-1:0]),
      .apb_write_commit(register_write),
      .decode_hit      (events_hit),
      .read_data       (events_rdata),
      .events          (events),
      .irq             (irq)
  );

  msh_regfile_status u_status (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_addr       (word_addr_q),
      .apb_read_commit(register_read),
      .decode_hit     (status_hit),
      .read_data      (status_rdata),
      .status         (status)
  );

  msh_regfile_maps u_maps (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_access         (apb_access),
      .apb_write          (write_q),
      .apb_addr           (word_addr_q),
      .apb_wdata          (wdata_q[COEF_W-1:0]),
      .decode_hit         (maps_hit),
      .write_refused      (maps_refused),
      .map_ready          (maps_ready),
      .map_rdata          (maps_rdata),
      .run                (cfg.run),
      .wiener_bank        (wiener_bank),
      .wiener_swap_pending(wiener_swap_pending),
      .seq_map_cp_addr    (seq_map_cp_addr),
      .map_seq_cp_data    (map_seq_cp_data),
      .track_map_cp_addr  (track_map_cp_addr),
      .map_track_cp_data  (map_track_cp_data),
      .seq_map_tps_addr   (seq_map_tps_addr),
      .map_seq_tps_data   (map_seq_tps_data),
      .track_map_tps_addr (track_map_tps_addr),
      .map_track_tps_data (map_track_tps_data),
      .ce_map_wiener_addr (ce_map_wiener_addr),
      .map_ce_wiener_data (map_ce_wiener_data),
      .map_rsmp_coef      (map_rsmp_coef)
  );

endmodule
