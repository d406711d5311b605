package ldb_tb_pkg;

  localparam int MAX_LANES = 256;
  localparam int ADC_BUS_MAX = 8 * MAX_LANES;
  localparam int WORD_BUS_MAX = 20 * MAX_LANES;
  localparam int BEAT_BUS_MAX = 30 * MAX_LANES;

  `include "ldb_regmap.vh"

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

  function automatic void fail(input string what);
    errors++;
    $error("%s: %s", bench, what);
  endfunction

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // expected words in order, each with its side bits and the clock it is due in (-1 for any)
  class word_scoreboard #(
      int WIDTH = 32,
      int SIDE_W = 1
  );
    typedef struct {
      bit [WIDTH-1:0]  data;
      bit [WIDTH-1:0]  mask;
      bit [SIDE_W-1:0] side;
      longint          due;
    } entry_t;

    string name;
    entry_t expected[$];
    longint compared;
    int mismatches;
    int reported;

    function new(input string name);
      this.name = name;
      compared = 0;
      mismatches = 0;
      reported = 0;
    endfunction

    function void push(input bit [WIDTH-1:0] data, input bit [SIDE_W-1:0] side = '0,
                       input longint due = -1, input bit [WIDTH-1:0] mask = '1);
      entry_t entry;
      entry.data = data;
      entry.mask = mask;
      entry.side = side;
      entry.due = due;
      expected.push_back(entry);
    endfunction

    // compares one word that the design gave, returns 1 when it matches
    function bit compare(input logic [WIDTH-1:0] data, input logic [SIDE_W-1:0] side = '0,
                         input longint now = -1);
      entry_t entry;
      string what;
      checks++;
      compared++;
      if (expected.size() == 0) begin
        what = $sformatf("%s word %0d with none expected", name, compared - 1);
      end else begin
        entry = expected.pop_front();
        if ($isunknown(data & entry.mask) || $isunknown(side))
          what = $sformatf("%s word %0d has unknown bits", name, compared - 1);
        else if ((data & entry.mask) !== (entry.data & entry.mask))
          what = $sformatf("%s word %0d: %h, expected %h", name, compared - 1, data & entry.mask,
                           entry.data & entry.mask);
        else if (side !== entry.side)
          what = $sformatf("%s word %0d: side %h, expected %h", name, compared - 1, side,
                           entry.side);
        else if (entry.due >= 0 && now >= 0 && now != entry.due)
          what = $sformatf("%s word %0d in clock %0d, due in %0d", name, compared - 1, now,
                           entry.due);
        else return 1'b1;
      end
      mismatches++;
      errors++;
      // the first mismatches tell the story, later ones only count
      if (reported < 10) $error("%s: %s", bench, what);
      reported++;
      return 1'b0;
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
