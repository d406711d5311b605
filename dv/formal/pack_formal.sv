module pack_formal #(
    parameter int LANES = 1
) (
    input logic       clk,
    input logic       cfg_eff_llr_en,
    input logic [1:0] pk_format_in,
    input logic       pk_valid_in,
    input logic       pk_token_in,
    input logic       m_axis_tready
);

  localparam int TDATA_W = 30 * LANES;
  localparam int CHUNK_W = TDATA_W / 3;
  localparam int TAG_W = 4;
  localparam int DEPTH = 4;

  logic                rst_n = 1'b0;
  logic [TAG_W-1:0]    next_tag;
  logic [TDATA_W-1:0]  pk_llr_in;
  logic                m_axis_tvalid;
  logic [TDATA_W-1:0]  m_axis_tdata;
  logic [        2:0]  m_axis_tuser;
  logic                pk_token_out;
  logic                inc_partial;
  logic                inc_overflow;

  always_ff @(posedge clk) rst_n <= 1'b1;

  always_comb assume (pk_format_in != 2'd3);

  // The packer registers its inputs at the port, so the reference packer below runs on the
  // inputs of the clock before. The chunks are tagged as they arrive at the port.
  logic             enable_d;
  logic [1:0]       format_d;
  logic             valid_d;
  logic [TAG_W-1:0] port_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_d <= 1'b0;
      valid_d  <= 1'b0;
      port_tag <= '0;
    end else begin
      enable_d <= cfg_eff_llr_en;
      valid_d  <= pk_valid_in;
      if (pk_valid_in && cfg_eff_llr_en) port_tag <= port_tag + TAG_W'(pk_format_in) + TAG_W'(1);
    end
    format_d <= pk_format_in;
  end

  // each chunk carries its own running tag
  logic [TAG_W-1:0] tag_1;
  logic [TAG_W-1:0] tag_2;

  assign tag_1     = port_tag + TAG_W'(1);
  assign tag_2     = port_tag + TAG_W'(2);
  assign pk_llr_in = {CHUNK_W'(tag_2), CHUNK_W'(tag_1), CHUNK_W'(port_tag)};

  ldb_llr_pack #(
      .LANES(LANES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_eff_llr_en(cfg_eff_llr_en),
      .pk_llr_in     (pk_llr_in),
      .pk_format_in  (pk_format_in),
      .pk_valid_in   (pk_valid_in),
      .pk_token_in   (pk_token_in),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .pk_token_out  (pk_token_out),
      .inc_partial   (inc_partial),
      .inc_overflow  (inc_overflow)
  );

  // reference packer
  logic             enable_q;
  logic [1:0]       fill;
  logic             first;
  logic [TAG_W-1:0] start_tag;
  logic             accept;
  logic             rise;
  logic [1:0]       fill_from;
  logic [2:0]       total;
  logic             complete;
  logic [TAG_W-1:0] beat_tag;

  assign accept    = valid_d && enable_d;
  assign rise      = enable_d && !enable_q;
  assign fill_from = rise ? 2'd0 : fill;
  assign total     = 3'(fill_from) + 3'(format_d) + 3'd1;
  assign complete  = accept && total >= 3'd3;
  assign beat_tag  = (fill_from == 2'd0) ? next_tag : start_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_tag <= '0;
      enable_q <= 1'b0;
      fill     <= 2'd0;
      first    <= 1'b0;
    end else begin
      enable_q <= enable_d;
      if (accept) next_tag <= next_tag + TAG_W'(format_d) + TAG_W'(1);

      if (!enable_d) fill <= 2'd0;
      else if (accept) fill <= complete ? 2'(total - 3'd3) : 2'(total);
      else if (rise) fill <= 2'd0;

      if (accept && fill_from == 2'd0) start_tag <= next_tag;
      if (complete && total > 3'd3) start_tag <= next_tag + TAG_W'(3'd3 - 3'(fill_from));

      if (complete) first <= 1'b0;
      else if (rise) first <= 1'b1;
    end
  end

  // reference skid queue of beats: tag, first flag and format
  localparam int ENTRY_W = TAG_W + 3;

  logic               pend_valid;
  logic [ENTRY_W-1:0] pend;
  logic [ENTRY_W-1:0] queue[DEPTH];
  logic [2:0]         used;
  logic               pop_taken;
  logic               push_taken;
  logic               drop;
  logic               drop_q;
  logic               partial_q;

  assign pop_taken  = m_axis_tready && used != 3'd0;
  assign push_taken = pend_valid && (used != 3'(DEPTH) || pop_taken);
  assign drop       = pend_valid && !push_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      used       <= 3'd0;
      drop_q     <= 1'b0;
      partial_q  <= 1'b0;
    end else begin
      pend_valid <= complete;
      pend       <= {first || rise, format_d, beat_tag};
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (pop_taken) queue[slot] <= (slot + 1 < DEPTH) ? queue[slot+1] : queue[slot];
      end
      if (push_taken) queue[pop_taken ? used - 3'd1 : used] <= pend;
      used      <= used + 3'(push_taken) - 3'(pop_taken);
      drop_q    <= drop;
      partial_q <= !enable_d && enable_q && fill != 2'd0;
    end
  end

  // outputs against the reference
  logic [TAG_W-1:0] head_tag;
  logic [      2:0] head_user;

  logic [TAG_W-1:0] head_tag_1;
  logic [TAG_W-1:0] head_tag_2;

  assign head_tag   = queue[0][TAG_W-1:0];
  assign head_user  = queue[0][ENTRY_W-1:TAG_W];
  assign head_tag_1 = head_tag + TAG_W'(1);
  assign head_tag_2 = head_tag + TAG_W'(2);

  always_comb begin
    if (rst_n) begin
      assert (m_axis_tvalid == (used != 3'd0));
      assert (inc_overflow == drop_q);
      assert (inc_partial == partial_q);
      if (m_axis_tvalid) begin
        assert (m_axis_tdata[0+:CHUNK_W] == CHUNK_W'(head_tag));
        assert (m_axis_tdata[CHUNK_W+:CHUNK_W] == CHUNK_W'(head_tag_1));
        assert (m_axis_tdata[2*CHUNK_W+:CHUNK_W] == CHUNK_W'(head_tag_2));
        assert (m_axis_tuser == head_user);
      end
    end
  end

  // stream held while stalled
  logic               stalled_q = 1'b0;
  logic [TDATA_W-1:0] tdata_q;
  logic [        2:0] tuser_q;

  always_ff @(posedge clk) begin
    stalled_q <= rst_n && m_axis_tvalid && !m_axis_tready;
    tdata_q   <= m_axis_tdata;
    tuser_q   <= m_axis_tuser;
  end

  always_comb begin
    if (rst_n && stalled_q) begin
      assert (m_axis_tvalid);
      assert (m_axis_tdata == tdata_q && m_axis_tuser == tuser_q);
    end
  end

endmodule
