`default_nettype none

module ldb_capture #(
    parameter integer LANES = 256
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  cap_start,
    input  wire [           3:0] cfg_cap_ctrl_tap,
    input  wire                  cfg_cap_ctrl_pol,
    input  wire [           3:0] cfg_cap_ctrl_trig,
    input  wire                  cap_addr_wr,
    input  wire [           5:0] cfg_cap_addr_word,
    input  wire [          15:0] cfg_cap_addr_lane,
    input  wire                  st_los,
    input  wire                  ev_lock_lost,
    input  wire                  inc_cma_restart,
    input  wire [           8:0] inc_slip_x,
    input  wire [           8:0] inc_slip_y,
    input  wire [   8*LANES-1:0] cap_adc_xi,
    input  wire [   8*LANES-1:0] cap_adc_xq,
    input  wire [   8*LANES-1:0] cap_adc_yi,
    input  wire [   8*LANES-1:0] cap_adc_yq,
    input  wire                  cap_adc_valid,
    input  wire [  20*LANES-1:0] cap_ing_x,
    input  wire [  20*LANES-1:0] cap_ing_y,
    input  wire                  cap_ing_valid,
    input  wire [  20*LANES-1:0] cap_cdb_x,
    input  wire [  20*LANES-1:0] cap_cdb_y,
    input  wire                  cap_cdb_valid,
    input  wire [6*20*LANES-1:0] cap_sec_x,
    input  wire [6*20*LANES-1:0] cap_sec_y,
    input  wire [           5:0] cap_sec_valid,
    input  wire [  12*LANES-1:0] cap_mimo_x,
    input  wire [  12*LANES-1:0] cap_mimo_y,
    input  wire                  cap_mimo_valid,
    input  wire [  12*LANES-1:0] cap_foe_x,
    input  wire [  12*LANES-1:0] cap_foe_y,
    input  wire                  cap_foe_valid,
    input  wire [  12*LANES-1:0] cap_cpr_x,
    input  wire [  12*LANES-1:0] cap_cpr_y,
    input  wire                  cap_cpr_valid,
    input  wire [  30*LANES-1:0] cap_llr,
    input  wire [           1:0] cap_llr_format,
    input  wire                  cap_llr_valid,
    output reg                   st_cap_busy,
    output reg                   st_cap_done,
    output wire [          23:0] st_cap_data,
    output wire                  st_cap_ready,
    output wire                  ev_cap_done
);

  `include "ldb_params.vh"
  `include "ldb_cap_params.vh"

  localparam integer GROUPS = 6;
  localparam [31:0] LAST_WORD = CAP_WORDS - 1;
  localparam [CAP_ROW_ADDR_W-1:0] LAST_ROW = LAST_WORD[CAP_ROW_ADDR_W-1:0];

  // rows of every source, source 2*b + pol
  wire [CAP_ROW_W-1:0] source_row[0:2*CAP_B_LLR-1];

  wire [CAP_ROW_W-1:0] adc_row_x;
  wire [CAP_ROW_W-1:0] adc_row_y;

  genvar lane, section;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ADC_W-1:0] adc_xi = cap_adc_xi[ADC_W*lane+:ADC_W];
      wire [ADC_W-1:0] adc_xq = cap_adc_xq[ADC_W*lane+:ADC_W];
      wire [ADC_W-1:0] adc_yi = cap_adc_yi[ADC_W*lane+:ADC_W];
      wire [ADC_W-1:0] adc_yq = cap_adc_yq[ADC_W*lane+:ADC_W];

      assign adc_row_x[CAP_ENTRY_W*lane+:CAP_ENTRY_W] = {
        {(CAP_HALF_W - ADC_W) {adc_xq[ADC_W-1]}},
        adc_xq,
        {(CAP_HALF_W - ADC_W) {adc_xi[ADC_W-1]}},
        adc_xi
      };
      assign adc_row_y[CAP_ENTRY_W*lane+:CAP_ENTRY_W] = {
        {(CAP_HALF_W - ADC_W) {adc_yq[ADC_W-1]}},
        adc_yq,
        {(CAP_HALF_W - ADC_W) {adc_yi[ADC_W-1]}},
        adc_yi
      };
    end
  endgenerate

  assign source_row[2*CAP_B_ADC]   = adc_row_x;
  assign source_row[2*CAP_B_ADC+1] = adc_row_y;

  // 10-bit word buses, sign-extended
  function [CAP_ROW_W-1:0] widen_samples;
    input [SMP_BUS_W-1:0] word;
    integer entry;
    reg [SMP_W-1:0] sample_i;
    reg [SMP_W-1:0] sample_q;
    begin
      for (entry = 0; entry < LANES; entry = entry + 1) begin
        sample_i = word[2*SMP_W*entry+:SMP_W];
        sample_q = word[2*SMP_W*entry+SMP_W+:SMP_W];
        widen_samples[CAP_ENTRY_W*entry+:CAP_ENTRY_W] = {
          {(CAP_HALF_W - SMP_W) {sample_q[SMP_W-1]}},
          sample_q,
          {(CAP_HALF_W - SMP_W) {sample_i[SMP_W-1]}},
          sample_i
        };
      end
    end
  endfunction

  assign source_row[2*CAP_B_ING]   = widen_samples(cap_ing_x);
  assign source_row[2*CAP_B_ING+1] = widen_samples(cap_ing_y);
  assign source_row[2*CAP_B_CDB]   = widen_samples(cap_cdb_x);
  assign source_row[2*CAP_B_CDB+1] = widen_samples(cap_cdb_y);

  generate
    for (section = 0; section < SECTIONS; section = section + 1) begin : g_section
      assign source_row[2*(CAP_B_SEC0+section)] = widen_samples(
          cap_sec_x[SMP_BUS_W*section+:SMP_BUS_W]
      );
      assign source_row[2*(CAP_B_SEC0+section)+1] = widen_samples(
          cap_sec_y[SMP_BUS_W*section+:SMP_BUS_W]
      );
    end
  endgenerate

  // symbol buses hold lanes/2 entries of i and q already
  localparam [CAP_ROW_W-SYM_BUS_W-1:0] NO_SYMBOLS = 0;

  assign source_row[2*CAP_B_MIMO] = {NO_SYMBOLS, cap_mimo_x};
  assign source_row[2*CAP_B_MIMO+1] = {NO_SYMBOLS, cap_mimo_y};
  assign source_row[2*CAP_B_FOE] = {NO_SYMBOLS, cap_foe_x};
  assign source_row[2*CAP_B_FOE+1] = {NO_SYMBOLS, cap_foe_y};
  assign source_row[2*CAP_B_CPR] = {NO_SYMBOLS, cap_cpr_x};
  assign source_row[2*CAP_B_CPR+1] = {NO_SYMBOLS, cap_cpr_y};

  // tap decode
  reg [CAP_SOURCES-1:0] start_source;
  reg [CAP_BOUNDARIES-1:0] start_boundary;

  always @(*) begin
    start_source   = {CAP_SOURCES{1'b0}};
    start_boundary = {CAP_BOUNDARIES{1'b0}};
    if (cfg_cap_ctrl_tap == CAP_TAP_ADC) begin
      start_boundary[CAP_B_ADC] = 1'b1;
      start_source[2*CAP_B_ADC+cfg_cap_ctrl_pol] = 1'b1;
    end else if (cfg_cap_ctrl_tap <= CAP_TAP_LLR) begin
      start_boundary[cfg_cap_ctrl_tap+1] = 1'b1;
      start_source[2*(cfg_cap_ctrl_tap+1)+cfg_cap_ctrl_pol] = 1'b1;
    end else begin
      // reserved codes capture zeros at the words of the ingress input
      start_boundary[CAP_B_ADC] = 1'b1;
    end
  end

  // control, kept at the boundary
  reg [1:0] state;
  reg [CAP_SOURCES-1:0] source_sel;
  reg [CAP_BOUNDARIES-1:0] boundary_sel;
  reg [CAP_TRIG_W-1:0] trig;
  reg [CAP_TRIG_W-1:0] event_q;
  reg los_prev;
  reg [CAP_ROW_ADDR_W-1:0] count;
  reg [CAP_TAP_STAGES-1:0] write_q;
  reg [CAP_TAP_STAGES-1:0] last_q;
  reg [CAP_ROW_ADDR_W-1:0] row_addr_q[0:CAP_LAST_STAGE];

  wire [CAP_BOUNDARIES-1:0] boundary_valid = {
    cap_llr_valid,
    cap_cpr_valid,
    cap_foe_valid,
    cap_mimo_valid,
    cap_sec_valid,
    cap_cdb_valid,
    cap_ing_valid,
    cap_adc_valid
  };
  wire take = (state == CAP_RUN) && |(boundary_valid & boundary_sel);
  wire take_last = take && (count == LAST_ROW);
  wire fire = (state == CAP_ARMED) && |(event_q & trig);
  wire complete = write_q[CAP_LAST_STAGE] && last_q[CAP_LAST_STAGE] && !cap_start;

  wire [CAP_TRIG_W-1:0] events;
  assign events[CAP_TRIG_LOS]  = st_los && !los_prev;
  assign events[CAP_TRIG_LOCK] = ev_lock_lost;
  assign events[CAP_TRIG_CMA]  = inc_cma_restart;
  assign events[CAP_TRIG_SLIP] = (|inc_slip_x) || (|inc_slip_y);

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= CAP_IDLE;
      source_sel   <= {CAP_SOURCES{1'b0}};
      boundary_sel <= {CAP_BOUNDARIES{1'b0}};
      trig         <= {CAP_TRIG_W{1'b0}};
      event_q      <= {CAP_TRIG_W{1'b0}};
      los_prev     <= 1'b0;
      count        <= {CAP_ROW_ADDR_W{1'b0}};
      write_q      <= {CAP_TAP_STAGES{1'b0}};
      last_q       <= {CAP_TAP_STAGES{1'b0}};
      for (stage = 0; stage < CAP_TAP_STAGES; stage = stage + 1) begin
        row_addr_q[stage] <= {CAP_ROW_ADDR_W{1'b0}};
      end
      st_cap_busy <= 1'b0;
      st_cap_done <= 1'b0;
    end else begin
      los_prev <= st_los;
      event_q <= events;

      // words in flight
      write_q <= cap_start ? {CAP_TAP_STAGES{1'b0}} : {write_q[CAP_LAST_STAGE-1:0], take};
      last_q <= cap_start ? {CAP_TAP_STAGES{1'b0}} : {last_q[CAP_LAST_STAGE-1:0], take_last};
      row_addr_q[0] <= count;
      for (stage = 1; stage < CAP_TAP_STAGES; stage = stage + 1) begin
        row_addr_q[stage] <= row_addr_q[stage-1];
      end

      if (cap_start) begin
        state <= CAP_PENDING;
        count <= {CAP_ROW_ADDR_W{1'b0}};
      end else begin
        case (state)
          CAP_PENDING: begin
            state        <= (cfg_cap_ctrl_trig == {CAP_TRIG_W{1'b0}}) ? CAP_RUN : CAP_ARMED;
            source_sel   <= start_source;
            boundary_sel <= start_boundary;
            trig         <= cfg_cap_ctrl_trig;
          end
          CAP_ARMED: if (fire) state <= CAP_RUN;
          CAP_RUN:
          if (take_last) begin
            state        <= CAP_IDLE;
            source_sel   <= {CAP_SOURCES{1'b0}};
            boundary_sel <= {CAP_BOUNDARIES{1'b0}};
          end else if (take) begin
            count <= count + 1'b1;
          end
          default:   ;
        endcase
      end

      // status
      if (cap_start) begin
        st_cap_busy <= 1'b1;
        st_cap_done <= 1'b0;
      end else if (complete) begin
        st_cap_busy <= 1'b0;
        st_cap_done <= 1'b1;
      end
    end
  end

  assign ev_cap_done = complete;

  // tap select: six groups of four sources and the llr group, then two or-trees
  wire [CAP_ROW_W-1:0] group_row[0:GROUPS];

  genvar group;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      ldb_capture_group #(
          .ROW_W(CAP_ROW_W)
      ) u_group (
          .clk(clk),
          .cap_rows({
            source_row[4*group+3], source_row[4*group+2], source_row[4*group+1], source_row[4*group]
          }),
          .cap_sel(source_sel[4*group+:4]),
          .cap_row_out(group_row[group])
      );
    end
  endgenerate

  ldb_capture_llr #(
      .LANES(LANES)
  ) u_llr (
      .clk           (clk),
      .cap_llr       (cap_llr),
      .cap_llr_format(cap_llr_format),
      .cap_sel       (source_sel[2*CAP_B_LLR+:2]),
      .cap_row_out   (group_row[GROUPS])
  );

  reg [CAP_ROW_W-1:0] tree_low;
  reg [CAP_ROW_W-1:0] tree_high;
  reg [CAP_ROW_W-1:0] write_row;

  always @(posedge clk) begin
    tree_low  <= group_row[0] | group_row[1] | group_row[2] | group_row[3];
    tree_high <= group_row[4] | group_row[5];
    write_row <= tree_low | tree_high | group_row[GROUPS];
  end

  // buffer
  wire [CAP_ROW_W-1:0] read_row;
  wire read_fetch;

  ldb_ram_sp #(
      .DEPTH(CAP_WORDS),
      .WIDTH(CAP_ROW_W)
  ) u_ram (
      .clk  (clk),
      .en   (write_q[CAP_LAST_STAGE] || read_fetch),
      .we   (write_q[CAP_LAST_STAGE]),
      .addr (write_q[CAP_LAST_STAGE] ? row_addr_q[CAP_LAST_STAGE] : cfg_cap_addr_word),
      .wdata(write_row),
      .rdata(read_row)
  );

  // read-out
  ldb_capture_read #(
      .LANES(LANES)
  ) u_read (
      .clk      (clk),
      .rst_n    (rst_n),
      .cap_read (st_cap_done),
      .cap_write(cap_addr_wr),
      .cap_word (cfg_cap_addr_word),
      .cap_lane (cfg_cap_addr_lane),
      .cap_rdata(read_row),
      .cap_entry(st_cap_data),
      .cap_ready(st_cap_ready),
      .cap_fetch(read_fetch)
  );

endmodule

`default_nettype wire
