// Persistent Rice cover points

package nel_rice_cov_pkg;

  localparam int REC_PICTURE = 8'h01;

  // Fields of the model's summary of one job, or of its walker counts in the random tests
  localparam string RICE_MAX = "rice_max";
  localparam string STAT_MAX = "stat_max";
  localparam string RICE_ABOVE4 = "rice_above4";
  localparam string STAT_WPP = "stat_wpp";
  localparam string STAT_DEP = "stat_dep";
  localparam string STAT_MOVED = "stat_moved";

  class nel_rice_cover;
    // Facts of one job
    bit          tool;
    int unsigned rice_max;
    int unsigned stat_max;
    bit          above4;
    bit          carried_wpp;
    bit          carried_dep;
    int          moved;

    // Jobs seen with the tool, for the test's summary line
    int unsigned pictures;
    int unsigned largest_rice;
    int unsigned largest_stat;
    longint      above4_blocks;
    longint      wpp_carries;
    longint      dep_carries;
    bit    [3:0] moved_types;

    covergroup job_cg;
      cp_rice_tool: coverpoint tool {bins on = {1};}
      cp_rice_max: coverpoint rice_max {
        bins up_to_4 = {[0 : 4]};
        bins above_4 = {[5 : 13]};
        bins rice_14 = {14};
      }
      corner_sub_block_start_above_4: coverpoint above4 {bins seen = {1};}
      cp_stat_max: coverpoint stat_max {
        bins low = {[1 : 19]};
        bins mid = {[20 : 39]};
        bins high = {[40 : 55]};
        bins stat_56 = {56};
      }
      corner_stat_carried_wpp: coverpoint carried_wpp {bins seen = {1};}
      corner_stat_carried_dependent: coverpoint carried_dep {bins seen = {1};}
    endgroup

    covergroup type_cg;
      cp_sb_type_moved: coverpoint moved {
        bins chroma = {0};
        bins chroma_skip = {1};
        bins luma = {2};
        bins luma_skip = {3};
      }
    endgroup

    function new();
      job_cg = new();
      type_cg = new();
    endfunction

    // A job whose picture record sets persistent_rice_adaptation_enabled_flag
    static function bit wants(ref logic [63:0] words[$]);
      if (words.size() < 3 || words[0][7:0] != REC_PICTURE) return 0;
      return words[2][44];
    endfunction

    static function longint field(longint stats[string], string name);
      return stats.exists(name) ? stats[name] : 0;
    endfunction

    // Sample one job from the words the block wrote and the model's figures of that job
    function void sample_job(ref logic [63:0] words[$], input longint stats[string]);
      if (!wants(words)) return;
      tool = 1;
      rice_max = field(stats, RICE_MAX);
      stat_max = field(stats, STAT_MAX);
      above4 = field(stats, RICE_ABOVE4) > 0;
      carried_wpp = field(stats, STAT_WPP) > 0;
      carried_dep = field(stats, STAT_DEP) > 0;
      pictures++;
      if (rice_max > largest_rice) largest_rice = rice_max;
      if (stat_max > largest_stat) largest_stat = stat_max;
      above4_blocks += field(stats, RICE_ABOVE4);
      wpp_carries += field(stats, STAT_WPP);
      dep_carries += field(stats, STAT_DEP);
      job_cg.sample();

      // Each sbType whose counter the job moved
      for (int k = 0; k < 4; k++) begin
        if (field(stats, $sformatf("%s%0d", STAT_MOVED, k)) > 0) begin
          moved = k;
          moved_types[k] = 1;
          type_cg.sample();
        end
      end
    endfunction

    function string summary();
      return $sformatf(
          {
            "%0d pictures, largest cRiceParam %0d, largest StatCoeff %0d, %0d sub-blocks starting",
            " above 4, nonzero counters carried %0d times over a row and %0d times into a dependent",
            " segment, counters moved for sbType %b"
          },
          pictures, largest_rice, largest_stat, above4_blocks, wpp_carries, dep_carries,
          moved_types);
    endfunction
  endclass
endpackage
