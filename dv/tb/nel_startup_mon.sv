// Picture and segment start-up monitor
`include "nel_defs.vh"

package nel_startup_pkg;

  localparam int MAX_ENGINES = 16;

  // Dispatches, in order per engine
  longint disp_cycle[MAX_ENGINES][$];
  bit disp_pending[MAX_ENGINES][$];
  int disp_segments[MAX_ENGINES][$];
  longint disp_beats[MAX_ENGINES][$];
  longint disp_first_beat[MAX_ENGINES][$];
  int outstanding[MAX_ENGINES];

  // Descriptor stream beats taken by each engine
  longint beats[MAX_ENGINES];

  // Segment starts, with the bins around them
  longint seg_cycle[MAX_ENGINES][$];
  int seg_index[MAX_ENGINES][$];
  longint seg_first_bin[MAX_ENGINES][$];
  longint seg_prev_bin[MAX_ENGINES][$];
  longint seg_beats[MAX_ENGINES][$];
  longint last_bin[MAX_ENGINES];

  // Engine paths, numbered as they are first seen
  int engine_ids[string];

  // Map a monitor's path to its engine: drop the monitor and the levels below nel_eng
  function automatic int engine_of(string path, int levels);
    int cut;
    string key;
    cut = path.len();
    for (int level = 0; level < levels; level++) begin
      cut--;
      while (cut > 0 && path.getc(cut) != ".") cut--;
    end
    key = path.substr(0, cut - 1);
    if (!engine_ids.exists(key)) engine_ids[key] = engine_ids.num();
    return engine_ids[key];
  endfunction

  function automatic void note_dispatch(int engine, longint cycle, int segments);
    disp_cycle[engine].push_back(cycle);
    disp_pending[engine].push_back(outstanding[engine] != 0);
    disp_segments[engine].push_back(segments);
    disp_beats[engine].push_back(beats[engine]);
    disp_first_beat[engine].push_back(-1);
    outstanding[engine]++;
  endfunction

  function automatic void note_beat(int engine, longint cycle);
    int last;
    last = disp_first_beat[engine].size() - 1;
    if (last >= 0 && disp_first_beat[engine][last] < 0) disp_first_beat[engine][last] = cycle;
    beats[engine]++;
  endfunction

  function automatic void note_done(int engine);
    if (outstanding[engine] > 0) outstanding[engine]--;
  endfunction

  function automatic void note_segment(int engine, longint cycle, int index);
    seg_cycle[engine].push_back(cycle);
    seg_index[engine].push_back(index);
    seg_first_bin[engine].push_back(-1);
    seg_prev_bin[engine].push_back(last_bin[engine]);
    seg_beats[engine].push_back(beats[engine]);
  endfunction

  function automatic void note_bin(int engine, longint cycle);
    int last;
    last = seg_cycle[engine].size() - 1;
    if (last >= 0 && seg_first_bin[engine][last] < 0 && cycle > seg_cycle[engine][last])
      seg_first_bin[engine][last] = cycle;
    last_bin[engine] = cycle;
  endfunction

  // Sample sets of the report
  typedef struct {
    longint count;
    longint total;
    longint most;
  } sample_set_t;

  function automatic sample_set_t add(sample_set_t set, longint value);
    sample_set_t result = set;
    result.count++;
    result.total += value;
    if (value > result.most) result.most = value;
    return result;
  endfunction

  function automatic void show(string label, sample_set_t set);
    if (set.count == 0) $display("startup: %s: none", label);
    else
      $display(
          "startup: %s: %0d, average %0.1f, largest %0d",
          label,
          set.count,
          real'(set.total) / real'(set.count),
          set.most
      );
  endfunction

  // Print the figures of every engine together; returns the number of faults found
  function automatic int report();
    sample_set_t pic_idle = '{0, 0, 0};
    sample_set_t idle_first_beat = '{0, 0, 0};
    sample_set_t idle_first_segment = '{0, 0, 0};
    sample_set_t idle_beats = '{0, 0, 0};
    sample_set_t pic_pending = '{0, 0, 0};
    sample_set_t pic_pending_gap = '{0, 0, 0};
    sample_set_t seg_all = '{0, 0, 0};
    sample_set_t seg_first_idle = '{0, 0, 0};
    sample_set_t seg_first_pending = '{0, 0, 0};
    sample_set_t seg_later = '{0, 0, 0};
    int faults = 0;
    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      int first_seg = 0;
      int expected_segs = 0;
      for (int p = 0; p < disp_segments[engine].size(); p++)
      expected_segs += disp_segments[engine][p];
      if (expected_segs != seg_cycle[engine].size()) begin
        $display("startup: engine %0d: %0d segment starts for %0d segment records", engine,
                 seg_cycle[engine].size(), expected_segs);
        faults++;
        continue;
      end

      // Pictures: dispatch to the first bin of the first segment
      for (int p = 0; p < disp_cycle[engine].size(); p++) begin
        longint first_bin;
        if (disp_segments[engine][p] == 0) continue;
        first_bin = seg_first_bin[engine][first_seg];
        if (first_bin < 0 || seg_index[engine][first_seg] != 0 ||
            (!disp_pending[engine][p] && disp_first_beat[engine][p] < 0)) begin
          $display("startup: engine %0d picture %0d: first segment index %0d, first bin %0d",
                   engine, p, seg_index[engine][first_seg], first_bin);
          faults++;
        end else if (disp_pending[engine][p]) begin
          pic_pending = add(pic_pending, first_bin - disp_cycle[engine][p]);
          pic_pending_gap = add(pic_pending_gap, first_bin - seg_prev_bin[engine][first_seg]);
        end else begin
          pic_idle = add(pic_idle, first_bin - disp_cycle[engine][p]);
          idle_first_beat =
              add(idle_first_beat, disp_first_beat[engine][p] - disp_cycle[engine][p]);
          idle_first_segment =
              add(idle_first_segment, seg_cycle[engine][first_seg] - disp_cycle[engine][p]);
          idle_beats = add(idle_beats, seg_beats[engine][first_seg] - disp_beats[engine][p]);
        end

        // Segments: start to first bin
        for (int s = first_seg; s < first_seg + disp_segments[engine][p]; s++) begin
          longint delay;
          if (seg_first_bin[engine][s] < 0) begin
            $display("startup: engine %0d segment start at cycle %0d has no bin", engine,
                     seg_cycle[engine][s]);
            faults++;
            continue;
          end
          delay   = seg_first_bin[engine][s] - seg_cycle[engine][s];
          seg_all = add(seg_all, delay);
          if (s != first_seg) seg_later = add(seg_later, delay);
          else if (disp_pending[engine][p]) seg_first_pending = add(seg_first_pending, delay);
          else seg_first_idle = add(seg_first_idle, delay);
        end
        first_seg += disp_segments[engine][p];
      end
    end
    show("pictures on an idle engine, dispatch to first bin", pic_idle);
    show("pictures on an idle engine, dispatch to first descriptor beat", idle_first_beat);
    show("pictures on an idle engine, dispatch to first segment start", idle_first_segment);
    show("pictures on an idle engine, descriptor beats before the first segment start", idle_beats);
    show("pending pictures, dispatch to first bin", pic_pending);
    show("pending pictures, last bin of the previous picture to first bin", pic_pending_gap);
    show("segments, start to first bin", seg_all);
    show("first segments on an idle engine, start to first bin", seg_first_idle);
    show("first segments of pending pictures, start to first bin", seg_first_pending);
    show("later segments, start to first bin", seg_later);
    if (pic_idle.count == 0 || pic_pending.count == 0 || seg_all.count == 0) begin
      $display("startup: a set of pictures or segments is empty");
      faults++;
    end
    return faults;
  endfunction

endpackage

// Dispatch handshake and picture completions of one engine
module nel_startup_disp_mon (
    input wire       clk,
    input wire       rst_n,
    input wire       disp_valid,
    input wire       disp_ready,
    input wire [9:0] disp_seg_count,
    input wire       eng_done_valid,
    input wire       ds_rd_valid,
    input wire       ds_rd_ready
);
  longint cycle = 0;
  int engine;

  initial engine = nel_startup_pkg::engine_of($sformatf("%m"), 1);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && eng_done_valid) nel_startup_pkg::note_done(engine);
    if (rst_n && ds_rd_valid && ds_rd_ready) nel_startup_pkg::note_beat(engine, cycle);
    if (rst_n && disp_valid && disp_ready)
      nel_startup_pkg::note_dispatch(engine, cycle, int'(disp_seg_count));
  end
endmodule

// Segment starts of the coding-tree unit
module nel_startup_seg_mon (
    input wire       clk,
    input wire       rst_n,
    input wire       seg_start,
    input wire [9:0] seg_index
);
  longint cycle = 0;
  int engine;

  initial engine = nel_startup_pkg::engine_of($sformatf("%m"), 2);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && seg_start) nel_startup_pkg::note_segment(engine, cycle, int'(seg_index));
  end
endmodule

// Decoded bins of the bin core: a regular, bypass or terminate operation that fires
module nel_startup_bin_mon (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`NEL_OP_W-1:0] s2_op,
    input wire                 s2_fire
);
  longint cycle = 0;
  int engine;

  initial engine = nel_startup_pkg::engine_of($sformatf("%m"), 2);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && s2_fire && (s2_op == `NEL_OP_REG || s2_op == `NEL_OP_BYP || s2_op == `NEL_OP_TRM))
      nel_startup_pkg::note_bin(engine, cycle);
  end
endmodule


// Bind only where the design has its RTL hierarchy, since a netlist keeps none of the signals
`ifndef NEL_GATE_LEVEL
bind nel_eng nel_startup_disp_mon u_nel_startup_disp_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .disp_valid    (disp_valid),
    .disp_ready    (disp_ready),
    .disp_seg_count(disp_seg_count),
    .eng_done_valid(eng_done_valid),
    .ds_rd_valid   (ds_rd_valid),
    .ds_rd_ready   (ds_rd_ready)
);

bind nel_ctu nel_startup_seg_mon u_nel_startup_seg_mon (
    .clk      (clk),
    .rst_n    (rst_n),
    .seg_start(seg_start),
    .seg_index(seg_index)
);

bind nel_bin nel_startup_bin_mon u_nel_startup_bin_mon (
    .clk    (clk),
    .rst_n  (rst_n),
    .s2_op  (s2_op),
    .s2_fire(s2_fire)
);
`endif
