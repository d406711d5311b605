package ldb_tb_pkg;

  localparam int MAX_LANES = 256;
  localparam int ADC_BUS_MAX = 8 * MAX_LANES;
  localparam int WORD_BUS_MAX = 20 * MAX_LANES;
  localparam int BEAT_BUS_MAX = 30 * MAX_LANES;

  `include "ldb_regmap.vh"

  // adc samples of one word at either end of the 8-bit range
  function automatic int count_clipped(
      input int lanes, input bit [ADC_BUS_MAX-1:0] xi, input bit [ADC_BUS_MAX-1:0] xq,
      input bit [ADC_BUS_MAX-1:0] yi, input bit [ADC_BUS_MAX-1:0] yq);
    int count = 0;
    for (int l = 0; l < lanes; l++) begin
      if (xi[8*l+:8] == 8'h7F || xi[8*l+:8] == 8'h80) count++;
      if (xq[8*l+:8] == 8'h7F || xq[8*l+:8] == 8'h80) count++;
      if (yi[8*l+:8] == 8'h7F || yi[8*l+:8] == 8'h80) count++;
      if (yq[8*l+:8] == 8'h7F || yq[8*l+:8] == 8'h80) count++;
    end
    return count;
  endfunction

  // adc model
  import "DPI-C" function int adc_open(input string base);
  import "DPI-C" function int adc_cfg_int(
    input string key,
    input int fallback
  );
  import "DPI-C" function void adc_restart();
  import "DPI-C" function void adc_next(
    input int tr_phase,
    output bit [ADC_BUS_MAX-1:0] xi,
    output bit [ADC_BUS_MAX-1:0] xq,
    output bit [ADC_BUS_MAX-1:0] yi,
    output bit [ADC_BUS_MAX-1:0] yq
  );

  string bench = "tb";
  longint checks;
  int errors;

  // the first errors tell the story, later ones are only counted
  function automatic void fail(input string what);
    errors++;
    if (errors <= 50) $error("%s: %s", bench, what);
    if (errors == 50) $display("%s: further errors are counted only", bench);
  endfunction

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // random integer from -limit to limit
  function automatic int uniform(input int limit);
    return int'($urandom_range(2 * limit)) - limit;
  endfunction

  // a run passes with at least one check and no error
  function automatic void finish_run(input string name);
    if (errors != 0 || checks == 0) $fatal(1, "%s: %0d errors in %0d checks", name, errors, checks);
    $display("PASS %s checks=%0d", name, checks);
    $finish;
  endfunction

  // expected words from the model in order, each of PARTS buses of SAMPLES samples, with side
  // bits and the clock it is due in (-1 for any)
  class word_scoreboard #(
      int SAMPLES  = 16,
      int SAMPLE_W = 20,
      int PARTS    = 1,
      int SIDE_W   = 1
  );
    localparam int PART_W = SAMPLES * SAMPLE_W;
    localparam int WORD_W = PARTS * PART_W;
    localparam int REPORTED = 10;
    localparam int LISTED = 16;

    typedef struct {
      bit [WORD_W-1:0] data;
      bit [WORD_W-1:0] mask;
      bit [SIDE_W-1:0] side;
      bit [SIDE_W-1:0] side_mask;
      longint          due;
    } entry_t;

    string name;
    string part_names[PARTS];
    string side_name;
    string sample_name;
    entry_t expected[$];
    entry_t last;
    longint compared;
    longint mismatches;
    longint missed_words;

    function new(input string name, input string side_name = "side");
      this.name = name;
      this.side_name = side_name;
      sample_name = "lane";
      foreach (part_names[p]) part_names[p] = (PARTS == 1) ? "" : $sformatf("part %0d", p);
      compared = 0;
      mismatches = 0;
      missed_words = 0;
    endfunction

    function void push(input bit [WORD_W-1:0] data, input bit [SIDE_W-1:0] side = '0,
                       input longint due = -1, input bit [WORD_W-1:0] mask = '1,
                       input bit [SIDE_W-1:0] side_mask = '1);
      entry_t entry;
      entry.data = data;
      entry.mask = mask;
      entry.side = side;
      entry.side_mask = side_mask;
      entry.due = due;
      expected.push_back(entry);
    endfunction

    function string lane_name(input int index);
      string part;
      part = part_names[index/SAMPLES];
      return $sformatf("%s%s%s %0d", part, part == "" ? "" : " ", sample_name, index % SAMPLES);
    endfunction

    function logic [SAMPLE_W-1:0] sample(input logic [WORD_W-1:0] word, input int index);
      return word[SAMPLE_W*index+:SAMPLE_W];
    endfunction

    function bit lane_differs(input logic [WORD_W-1:0] data, input int index);
      logic [SAMPLE_W-1:0] lane_mask;
      lane_mask = sample(last.mask, index);
      return (sample(data, index) & lane_mask) !== (sample(last.data, index) & lane_mask);
    endfunction

    // compares one word of the design with the next expected one, 1 when they match
    function bit compare(input logic [WORD_W-1:0] data, input logic [SIDE_W-1:0] side = '0,
                         input longint now = -1);
      string what;
      int first;
      int differing;
      bit listed;
      checks++;
      compared++;
      what = "";
      listed = 1'b0;
      if (expected.size() == 0) begin
        what = "none expected";
      end else begin
        last = expected.pop_front();
        listed = 1'b1;
        first = -1;
        differing = 0;
        for (int index = 0; index < PARTS * SAMPLES; index++)
          if (lane_differs(data, index)) begin
            if (first < 0) first = index;
            differing++;
          end
        if (first >= 0)
          what = $sformatf("%s seen %h, expected %h (%0d of %0d differ)", lane_name(first),
                           sample(data, first), sample(last.data, first), differing,
                           PARTS * SAMPLES);
        if ((side & last.side_mask) !== (last.side & last.side_mask))
          what = {what, what == "" ? "" : ", ", $sformatf("%s seen %h, expected %h", side_name,
                  side & last.side_mask, last.side & last.side_mask)};
        if (last.due >= 0 && now >= 0 && now != last.due)
          what = {what, what == "" ? "" : ", ", $sformatf("due in clock %0d", last.due)};
        if (what == "") return 1'b1;
      end
      mismatches++;
      errors++;
      if (mismatches <= REPORTED)
        $error("%s: %s word %0d%s: %s", bench, name, compared - 1,
               now >= 0 ? $sformatf(" in clock %0d", now) : "", what);
      if (mismatches == 1 && listed) begin
        differing = 0;
        for (int index = 0; index < PARTS * SAMPLES && differing < LISTED; index++)
          if (lane_differs(data, index)) begin
            $display("  %s seen %h expected %h", lane_name(index), sample(data, index),
                     sample(last.data, index));
            differing++;
          end
      end
      return 1'b0;
    endfunction

    // called in a clock without a word, drops and reports the words due by now
    function int missed(input longint now);
      int count;
      count = 0;
      while (expected.size() != 0 && expected[0].due >= 0 && expected[0].due <= now) begin
        last = expected.pop_front();
        missed_words++;
        count++;
        fail($sformatf("%s word due in clock %0d missing in clock %0d", name, last.due, now));
      end
      return count;
    endfunction

    function int pending();
      return expected.size();
    endfunction

    function longint next_due();
      return expected.size() == 0 ? -1 : expected[0].due;
    endfunction

    function void flush();
      expected.delete();
    endfunction
  endclass

endpackage
