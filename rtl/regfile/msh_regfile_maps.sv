// Map memories behind the APB slave, with the consumers' read ports.
// An APB map access starts in its first access cycle, is granted when the memory's ports allow,
// reads the entry in the clock after the grant and completes in the clock after that. Writes to
// the lists and the prefilter need a stopped receiver, and the Wiener window writes the inactive
// bank unless a swap is pending.
module msh_regfile_maps
  import msh_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  apb_access,
    input  logic                                  apb_write,
    input  logic [    APB_ADDR_W-1:0]             apb_addr,
    input  logic [        COEF_W-1:0]             apb_wdata,
    output logic                                  decode_hit,
    output logic                                  write_refused,
    output logic                                  map_ready,
    output logic [    APB_DATA_W-1:0]             map_rdata,
    input  logic                                  run,
    input  logic                                  wiener_bank,
    input  logic                                  wiener_swap_pending,
    input  logic [ CP_MAP_ADDR_W-1:0]             seq_map_cp_addr,
    output logic [     CAR_IDX_W-1:0]             map_seq_cp_data,
    input  logic [ CP_MAP_ADDR_W-1:0]             track_map_cp_addr,
    output logic [     CAR_IDX_W-1:0]             map_track_cp_data,
    input  logic [TPS_MAP_ADDR_W-1:0]             seq_map_tps_addr,
    output logic [     CAR_IDX_W-1:0]             map_seq_tps_data,
    input  logic [TPS_MAP_ADDR_W-1:0]             track_map_tps_addr,
    output logic [     CAR_IDX_W-1:0]             map_track_tps_data,
    input  logic [ WIENER_ADDR_W-1:0]             ce_map_wiener_addr,
    output logic [        COEF_W-1:0]             map_ce_wiener_data,
    output logic [PREFILTER_TAPS-1:0][COEF_W-1:0] map_rsmp_coef
);

  localparam int PREFILTER_ADDR_W = $clog2(PREFILTER_TAPS);

  // The prefilter resets to the 8 MHz set, which matches the reset bandwidth and nominal rate, so a
  // receiver set up for an 8 MHz channel runs without loading it. Tap 0 (the centre) is last.
  localparam logic [PREFILTER_TAPS-1:0][COEF_W-1:0] PREFILTER_RESET = {
    COEF_W'(40),
    COEF_W'(0),
    COEF_W'(-124),
    COEF_W'(84),
    COEF_W'(220),
    COEF_W'(-308),
    COEF_W'(-233),
    COEF_W'(701),
    COEF_W'(0),
    COEF_W'(-1224),
    COEF_W'(724),
    COEF_W'(1769),
    COEF_W'(-2510),
    COEF_W'(-2184),
    COEF_W'(10074),
    COEF_W'(18711)
  };
  localparam logic [APB_ADDR_W-1:0] WIENER_ACTIVE_OFFSET = 14'h0200;

  typedef enum logic [1:0] {
    MAP_IDLE = 2'd0,
    MAP_DATA = 2'd1,
    MAP_DONE = 2'd2
  } map_state_e;

  function automatic logic in_window(logic [APB_ADDR_W-1:0] addr, logic [APB_ADDR_W-1:0] base,
                                     int depth);
    return (addr >= base) && (32'(addr) < (32'(base) + 4 * depth));
  endfunction

  map_state_e                        state_q;
  logic                              cp_hit;
  logic                              tps_hit;
  logic                              prefilter_hit;
  logic                              wiener_hit;
  logic                              wiener_active_hit;
  logic                              start;
  logic                              granted;
  logic                              cp_grant;
  logic                              tps_grant;
  logic       [       CAR_IDX_W-1:0] cp_apb_rdata;
  logic       [       CAR_IDX_W-1:0] tps_apb_rdata;
  logic       [          COEF_W-1:0] prefilter_q           [PREFILTER_TAPS];
  logic       [          COEF_W-1:0] wiener_bank0_q        [  WIENER_DEPTH];
  logic       [          COEF_W-1:0] wiener_bank1_q        [  WIENER_DEPTH];
  logic       [          COEF_W-1:0] wiener_active_entry;
  logic       [          COEF_W-1:0] wiener_inactive_entry;
  logic       [          COEF_W-1:0] wiener_port_q;
  logic       [PREFILTER_ADDR_W-1:0] prefilter_index;
  logic       [   WIENER_ADDR_W-1:0] wiener_index;
  logic       [          COEF_W-1:0] entry_data;
  logic       [          COEF_W-1:0] map_rdata_q;

  // address windows
  assign cp_hit = in_window(apb_addr, MAP_CP_BASE, CP_MAP_DEPTH);
  assign tps_hit = in_window(apb_addr, MAP_TPS_BASE, TPS_MAP_DEPTH);
  assign prefilter_hit = in_window(apb_addr, MAP_PREFILTER_BASE, PREFILTER_TAPS);
  assign wiener_hit = in_window(apb_addr, MAP_WIENER_BASE, WIENER_DEPTH);
  assign wiener_active_hit = in_window(
      apb_addr, MAP_WIENER_BASE + WIENER_ACTIVE_OFFSET, WIENER_DEPTH
  );
  assign decode_hit = cp_hit | tps_hit | prefilter_hit | wiener_hit | wiener_active_hit;
  assign write_refused = wiener_active_hit | ((cp_hit | tps_hit | prefilter_hit) & run)
      | (wiener_hit & wiener_swap_pending);

  assign prefilter_index = apb_addr[2+:PREFILTER_ADDR_W];
  assign wiener_index = apb_addr[2+:WIENER_ADDR_W];

  // access sequence
  assign start = apb_access && decode_hit && !(apb_write && write_refused) && state_q == MAP_IDLE;
  assign granted = (cp_hit & cp_grant) | (tps_hit & tps_grant) | prefilter_hit | wiener_hit
      | wiener_active_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MAP_IDLE;
    end else begin
      case (state_q)
        MAP_IDLE: if (start && granted) state_q <= MAP_DATA;
        MAP_DATA: state_q <= MAP_DONE;
        default:  state_q <= MAP_IDLE;
      endcase
    end
  end

  assign map_ready = apb_access && state_q == MAP_DONE;

  // list maps
  msh_regfile_map #(
      .DEPTH     (CP_MAP_DEPTH),
      .WIDTH     (CAR_IDX_W),
      .READ_PORTS(2)
  ) u_cp_map (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_addr  ({track_map_cp_addr, seq_map_cp_addr}),
      .port_data  ({map_track_cp_data, map_seq_cp_data}),
      .apb_request(start && cp_hit),
      .apb_write  (apb_write),
      .apb_addr   (apb_addr[2+:CP_MAP_ADDR_W]),
      .apb_wdata  (apb_wdata[CAR_IDX_W-1:0]),
      .apb_grant  (cp_grant),
      .apb_rdata  (cp_apb_rdata)
  );

  msh_regfile_map #(
      .DEPTH     (TPS_MAP_DEPTH),
      .WIDTH     (CAR_IDX_W),
      .READ_PORTS(2)
  ) u_tps_map (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_addr  ({track_map_tps_addr, seq_map_tps_addr}),
      .port_data  ({map_track_tps_data, map_seq_tps_data}),
      .apb_request(start && tps_hit),
      .apb_write  (apb_write),
      .apb_addr   (apb_addr[2+:TPS_MAP_ADDR_W]),
      .apb_wdata  (apb_wdata[CAR_IDX_W-1:0]),
      .apb_grant  (tps_grant),
      .apb_rdata  (tps_apb_rdata)
  );

  // prefilter coefficients
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < PREFILTER_TAPS; t++) begin
        prefilter_q[t] <= PREFILTER_RESET[t];
      end
    end else if (start && prefilter_hit && apb_write) begin
      prefilter_q[prefilter_index] <= apb_wdata[COEF_W-1:0];
    end
  end

  for (genvar t = 0; t < PREFILTER_TAPS; t++) begin : g_prefilter
    assign map_rsmp_coef[t] = prefilter_q[t];
  end

  // Wiener banks
  always_ff @(posedge clk) begin
    if (start && wiener_hit && apb_write && wiener_bank) begin
      wiener_bank0_q[wiener_index] <= apb_wdata[COEF_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (start && wiener_hit && apb_write && !wiener_bank) begin
      wiener_bank1_q[wiener_index] <= apb_wdata[COEF_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wiener_port_q <= '0;
    end else begin
      wiener_port_q <= wiener_bank ? wiener_bank1_q[ce_map_wiener_addr]
          : wiener_bank0_q[ce_map_wiener_addr];
    end
  end

  assign map_ce_wiener_data = wiener_port_q;
  assign wiener_active_entry = wiener_bank ? wiener_bank1_q[wiener_index]
      : wiener_bank0_q[wiener_index];
  assign wiener_inactive_entry = wiener_bank ? wiener_bank0_q[wiener_index]
      : wiener_bank1_q[wiener_index];

  // APB read data; the list maps register their own
  always_comb begin
    entry_data = '0;
    if (prefilter_hit) entry_data = prefilter_q[prefilter_index];
    else if (wiener_hit) entry_data = wiener_inactive_entry;
    else if (wiener_active_hit) entry_data = wiener_active_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_rdata_q <= '0;
    end else if (state_q == MAP_DATA) begin
      map_rdata_q <= entry_data;
    end
  end

  always_comb begin
    map_rdata = APB_DATA_W'(map_rdata_q);
    if (cp_hit) map_rdata = APB_DATA_W'(cp_apb_rdata);
    else if (tps_hit) map_rdata = APB_DATA_W'(tps_apb_rdata);
  end

endmodule
