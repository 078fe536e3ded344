// Testbench classes: memory model, register and job drivers, streams and scoreboard

package nel_tb_pkg;

  localparam int ADDR_WIDTH = 40;
  localparam int ID_WIDTH = 4;
  localparam int NUM_IDS = 2 ** ID_WIDTH;

  // Register offsets, from the register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_MAX_SIZE = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam logic [11:0] REG_ERR_STICKY = 12'h014;
  localparam logic [11:0] REG_IRQ_EN = 12'h018;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h01C;
  localparam logic [11:0] REG_CNT_CLEAR = 12'h020;
  localparam logic [11:0] REG_CMD_BS_LO = 12'h040;
  localparam logic [11:0] REG_CMD_BS_HI = 12'h044;
  localparam logic [11:0] REG_CMD_BS_LEN = 12'h048;
  localparam logic [11:0] REG_CMD_REC_LO = 12'h04C;
  localparam logic [11:0] REG_CMD_REC_HI = 12'h050;
  localparam logic [11:0] REG_CMD_REC_SIZE = 12'h054;
  localparam logic [11:0] REG_CMD_TAG = 12'h058;
  localparam logic [11:0] REG_CMD_PUSH = 12'h05C;
  localparam logic [11:0] REG_CPL_INFO = 12'h080;
  localparam logic [11:0] REG_CPL_ERR_CTU = 12'h084;
  localparam logic [11:0] REG_CPL_BYTES = 12'h088;
  localparam logic [11:0] REG_CPL_BINS = 12'h08C;
  localparam logic [11:0] REG_CPL_CYCLES = 12'h090;
  localparam logic [11:0] REG_CPL_REC_BYTES = 12'h094;
  localparam logic [11:0] REG_CPL_POP = 12'h09C;
  localparam logic [11:0] REG_ENG_BASE = 12'h100;
  localparam logic [11:0] REG_ENG_STRIDE = 12'h040;
  localparam logic [11:0] ENG_BUSY = 12'h000;
  localparam logic [11:0] ENG_REG_BINS = 12'h004;
  localparam logic [11:0] ENG_BYP_BINS = 12'h008;
  localparam logic [11:0] ENG_TRM_BINS = 12'h00C;
  localparam logic [11:0] ENG_PF_STALL = 12'h010;
  localparam logic [11:0] ENG_FD_STALL = 12'h014;
  localparam logic [11:0] ENG_RC_STALL = 12'h018;

  // Error codes used by the tests
  localparam int ERR_AXI_READ = 8'h20;
  localparam int ERR_NO_SLICE = 8'h16;
  localparam int ERR_AXI_WRITE = 8'h21;
  localparam int ERR_REC_OVERFLOW = 8'h22;

  // Address map of the tests
  localparam longint unsigned REC_BASE = 40'h20_0000_0000;
  localparam longint unsigned GEN_BASE = 40'h30_0000_0000;

  // Check counters shared by every class
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;

  // Cycle of the last sign of progress, for the watchdog
  longint unsigned last_progress = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $error("check failed: %s", what);
    end
  endfunction

  // Reference model entry points
  import "DPI-C" function int nelmodel_encode(
    int seed,
    int width,
    int height,
    int ctb,
    int tile_cols,
    int tile_rows,
    int wpp,
    int slices,
    int dep_slices,
    int pcm,
    int tskip,
    int scaling,
    int density,
    int qp,
    int bitdepth,
    int frames
  );
  import "DPI-C" function void nelmodel_params_reset(int seed);
  import "DPI-C" function int nelmodel_param(
    string name,
    int value
  );
  import "DPI-C" function int nelmodel_encode_params();
  import "DPI-C" function int nelmodel_stream_save(string path);
  import "DPI-C" function longint nelmodel_walk_count(string name);
  import "DPI-C" function int nelmodel_stream_byte(int index);
  import "DPI-C" function void nelmodel_stream_reset();
  import "DPI-C" function void nelmodel_stream_push(int value);
  import "DPI-C" function int nelmodel_decode(
    longint base,
    int max_width,
    int max_height
  );
  import "DPI-C" function int nelmodel_job_start(int j);
  import "DPI-C" function int nelmodel_job_length(int j);
  import "DPI-C" function int nelmodel_job_error(int j);
  import "DPI-C" function int nelmodel_job_err_ctu(int j);
  import "DPI-C" function longint nelmodel_job_bins(int j);
  import "DPI-C" function int nelmodel_job_words(
    int j,
    int section
  );
  import "DPI-C" function longint nelmodel_job_word(
    int j,
    int section,
    int index
  );
  import "DPI-C" function longint nelmodel_job_word_bins(
    int j,
    int index
  );
  import "DPI-C" function int nelmodel_job_rice_max(int j);
  import "DPI-C" function int nelmodel_job_stat_coeff_max(int j);
  import "DPI-C" function longint nelmodel_job_rice_starts_above4(int j);
  import "DPI-C" function longint nelmodel_job_aligned_groups(int j);

  // One job as software sees it
  class nel_job;
    longint unsigned        bs_addr;
    int unsigned            bs_len;
    longint unsigned        rec_addr;
    int unsigned            rec_size;
    int unsigned            tag;
    string                  name;

    // Expected results, from the reference model
    logic            [63:0] exp_words     [$];
    int unsigned            exp_hdr_words;
    bit                     exp_known;
    int unsigned            exp_error;
    int unsigned            exp_err_ctu;
    int unsigned            exp_bin_count;
    int unsigned            exp_rec_bytes;

    // Picture bin count of the model at each CTU-section record, in record order
    longint                 exp_dates     [$];

    // Injected read error: the completion must report it and the records are not compared
    bit                     read_error;

    // Read error on an engine's bitstream stream: the records and bins of the segment it stops
    // must agree with the model's record bin counts
    bit                     bs_read_error;

    // Memory model injection of that error, or -1 when the job has none of its own
    int                     bs_err_index = -1;

    // Record buffer cut below the model's record bytes: the overflow must be reported
    bit                     rec_short;

    // The cut job must keep exactly the model's whole records that fit, in both sections
    bit                     rec_exact;

    // Injected write error in the CTU section: the completion must report it
    bit                     write_error;

    // A dependent segment right after a segment left out of the access unit, which the model
    // skips and the block decodes: only what precedes the gap is compared (check_dependent_gap)
    bit                     dependent_gap;

    // CTU after the gap whose left edge rows from left_row down no CTU has written since reset,
    // or -1: its records must hold an intra prediction block at its left edge in those rows
    int                     left_ctu = -1;
    int unsigned            left_row;

    // Stream block of the manifest and record buffer region in the memory model
    int unsigned            block;
    int unsigned            region;

    // Cycles of the push and of the completion
    longint unsigned        push_cycle;
    longint unsigned        done_cycle;

    // Record words read back from memory, kept when every one equals the model's
    logic            [63:0] got_words     [$];
    bit                     words_match;

    // Figures of the model for this job, by summary field name
    longint                 model_stats   [string];

    // The model's bin trace ends a segment of this job inside an aligned group (manifest tests)
    bit                     exp_group_abort;

    // Completion error, and whether the completion equals the model's, kept by the scoreboard
    int unsigned            got_error;
    bit                     completion_match;

    // Engine, busy cycles and bytes of the completion, kept by the job driver
    int unsigned            got_engine;
    int unsigned            got_cycles;
    int unsigned            got_bytes;

    function nel_job copy();
      nel_job other = new();
      other.bs_addr = bs_addr;
      other.bs_len = bs_len;
      other.rec_size = rec_size;
      other.name = name;
      other.block = block;
      other.exp_words = exp_words;
      other.exp_hdr_words = exp_hdr_words;
      other.exp_known = exp_known;
      other.exp_error = exp_error;
      other.exp_err_ctu = exp_err_ctu;
      other.exp_bin_count = exp_bin_count;
      other.exp_rec_bytes = exp_rec_bytes;
      other.exp_dates = exp_dates;
      other.model_stats = model_stats;
      other.exp_group_abort = exp_group_abort;
      other.rec_short = rec_short;
      other.rec_exact = rec_exact;
      other.write_error = write_error;
      other.dependent_gap = dependent_gap;
      other.left_ctu = left_ctu;
      other.left_row = left_row;
      return other;
    endfunction
  endclass

  // AXI4 slave memory with latency, back-pressure, interleaving and errors
  class nel_mem;
    virtual nel_axi_if #(ADDR_WIDTH, ID_WIDTH) vif;

    byte unsigned                              data[longint unsigned];
    bit                                        written[longint unsigned];

    int unsigned                               read_latency                             = 200;
    int unsigned                               read_jitter                              = 20;
    int unsigned                               write_latency                            = 200;
    int unsigned                               arready_percent                          = 75;
    int unsigned                               awready_percent                          = 75;
    int unsigned                               wready_percent                           = 75;
    int unsigned                               rgap_percent                             = 10;

    // Read error injection: an address range, the ID it applies to (-1 any) and bursts left to fail
    longint unsigned                           rerr_lo                   [      $];
    longint unsigned                           rerr_hi                   [      $];
    int                                        rerr_id                   [      $];
    int                                        rerr_id_last              [      $];
    int unsigned                               rerr_count                [      $];
    bit                                        rerr_busy                 [      $];
    int unsigned                               rerr_outstanding          [      $];
    int unsigned                               rerr_hit_id               [      $];
    int unsigned                               rerr_hits;

    // Last failed burst of each injection once its last beat is answered, and the beats of that
    // burst that its ID has since read again with OKAY
    bit                                        rerr_failed               [      $];
    int unsigned                               rerr_fail_id              [      $];
    longint unsigned                           rerr_fail_lo              [      $];
    int unsigned                               rerr_fail_beats           [      $];
    bit                        [         15:0] rerr_reread               [      $];

    // Write error injection: an address range and bursts left to fail
    longint unsigned                           werr_lo                   [      $];
    longint unsigned                           werr_hi                   [      $];
    int unsigned                               werr_count                [      $];
    int unsigned                               werr_hits;

    // Record buffers the block may write, with the cycles of their first and last write
    longint unsigned                           allow_lo                  [      $];
    longint unsigned                           allow_hi                  [      $];
    longint unsigned                           allow_first               [      $];
    longint unsigned                           allow_last                [      $];

    // Cycle of the first read burst into each record buffer, kept only when asked
    bit                                        track_reads;
    longint unsigned                           read_first                [      $];

    // Pending read bursts per ID
    longint unsigned                           rd_addr                   [NUM_IDS] [$];
    int unsigned                               rd_beats                  [NUM_IDS] [$];
    int unsigned                               rd_first_beats            [NUM_IDS] [$];
    longint unsigned                           rd_due                    [NUM_IDS] [$];
    bit                                        rd_err                    [NUM_IDS] [$];
    int                                        rd_err_index              [NUM_IDS] [$];

    // Write bursts waiting for data, then for their response
    longint unsigned                           aw_addr                   [      $];
    int unsigned                               aw_beats                  [      $];
    int unsigned                               aw_id                     [      $];
    int unsigned                               aw_done_beats;
    int unsigned                               b_id                      [      $];
    bit                                        b_err                     [      $];
    longint unsigned                           b_due                     [      $];

    bit                                        in_reset;
    bit                                        trace;
    longint unsigned                           cycle;
    int unsigned                               reads_issued;
    int unsigned                               writes_issued;
    int unsigned                               max_outstanding           [NUM_IDS];
    longint unsigned                           read_bytes;
    longint unsigned                           write_bytes;

    function new(virtual nel_axi_if #(ADDR_WIDTH, ID_WIDTH) vif);
      this.vif = vif;
    endfunction

    function void load(longint unsigned addr, byte unsigned bytes[$]);
      foreach (bytes[i]) data[addr+i] = bytes[i];
    endfunction

    function byte unsigned peek(longint unsigned addr);
      return data.exists(addr) ? data[addr] : 8'h00;
    endfunction

    function logic [63:0] peek_word(longint unsigned addr);
      logic [63:0] word;
      for (int i = 0; i < 8; i++) word[8*i+:8] = peek(addr + i);
      return word;
    endfunction

    function int unsigned allow(longint unsigned lo, longint unsigned hi);
      allow_lo.push_back(lo);
      allow_hi.push_back(hi);
      allow_first.push_back(0);
      allow_last.push_back(0);
      read_first.push_back(0);
      return allow_lo.size() - 1;
    endfunction

    function int find_region(longint unsigned addr);
      for (int i = allow_lo.size() - 1; i >= 0; i--)
      if (addr >= allow_lo[i] && addr < allow_hi[i]) return i;
      return -1;
    endfunction

    // Fail the next COUNT bursts of ID (-1 any, or the IDs up to ID_LAST) that touch [lo, hi),
    // only while another burst of the same ID is outstanding when BUSY is set
    function void inject_read_error(int id, longint unsigned lo, longint unsigned hi,
                                    int unsigned count = 1, bit busy = 0, int id_last = -1);
      rerr_lo.push_back(lo);
      rerr_hi.push_back(hi);
      rerr_id.push_back(id);
      rerr_id_last.push_back(id_last < id ? id : id_last);
      rerr_count.push_back(count);
      rerr_busy.push_back(busy);
      rerr_failed.push_back(0);
      rerr_fail_id.push_back(0);
      rerr_fail_lo.push_back(0);
      rerr_fail_beats.push_back(0);
      rerr_reread.push_back(0);
    endfunction

    // Index of the injection that fails a burst, or -1
    function int take_read_error(int unsigned id, longint unsigned lo, longint unsigned hi);
      foreach (rerr_lo[i]) begin
        if (rerr_count[i] > 0 && (rerr_id[i] < 0 || (id >= rerr_id[i] && id <= rerr_id_last[i]))
            && lo < rerr_hi[i]
            && hi > rerr_lo[i] && (!rerr_busy[i] || rd_addr[id].size() > 0)) begin
          rerr_count[i]--;
          rerr_hits++;
          rerr_outstanding.push_back(rd_addr[id].size());
          rerr_hit_id.push_back(id);
          return i;
        end
      end
      return -1;
    endfunction

    // Keep the failed burst of an injection once its last beat is answered
    function void note_read_failed(int index, int unsigned id, longint unsigned lo,
                                   int unsigned beats);
      rerr_failed[index] = 1;
      rerr_fail_id[index] = id;
      rerr_fail_lo[index] = lo;
      rerr_fail_beats[index] = beats;
      rerr_reread[index] = 0;
    endfunction

    // Mark the beat at ADDR of every failed burst of ID as read again with OKAY
    function void note_read_okay(int unsigned id, longint unsigned addr);
      foreach (rerr_failed[i]) begin
        if (rerr_failed[i] && rerr_fail_id[i] == id && addr >= rerr_fail_lo[i] &&
            addr < rerr_fail_lo[i] + 16 * rerr_fail_beats[i])
          rerr_reread[i][(addr-rerr_fail_lo[i])>>4] = 1;
      end
    endfunction

    // Whether the failed burst of an injection was read again whole on its ID and answered OKAY
    function bit read_error_reread(int index, output int unsigned id, output longint unsigned lo,
                                   output longint unsigned hi);
      bit [15:0] all_beats;
      id = 0;
      lo = 0;
      hi = 0;
      if (index < 0 || index >= rerr_failed.size() || !rerr_failed[index]) return 0;
      id = rerr_fail_id[index];
      lo = rerr_fail_lo[index];
      hi = lo + 16 * rerr_fail_beats[index];
      all_beats = 16'((32'h1 << rerr_fail_beats[index]) - 1);
      return (rerr_reread[index] & all_beats) == all_beats;
    endfunction

    // Answer the next COUNT write bursts that touch [lo, hi) with SLVERR
    function void inject_write_error(longint unsigned lo, longint unsigned hi,
                                     int unsigned count = 1);
      werr_lo.push_back(lo);
      werr_hi.push_back(hi);
      werr_count.push_back(count);
    endfunction

    function bit take_write_error(longint unsigned lo, longint unsigned hi);
      foreach (werr_lo[i]) begin
        if (werr_count[i] > 0 && lo < werr_hi[i] && hi > werr_lo[i]) begin
          werr_count[i]--;
          werr_hits++;
          return 1;
        end
      end
      return 0;
    endfunction

    function void clear_write_errors();
      werr_lo.delete();
      werr_hi.delete();
      werr_count.delete();
    endfunction

    function void clear_read_errors();
      rerr_lo.delete();
      rerr_hi.delete();
      rerr_id.delete();
      rerr_id_last.delete();
      rerr_count.delete();
      rerr_busy.delete();
      rerr_failed.delete();
      rerr_fail_id.delete();
      rerr_fail_lo.delete();
      rerr_fail_beats.delete();
      rerr_reread.delete();
    endfunction

    function void reset_state();
      for (int id = 0; id < NUM_IDS; id++) begin
        rd_addr[id].delete();
        rd_beats[id].delete();
        rd_first_beats[id].delete();
        rd_due[id].delete();
        rd_err[id].delete();
        rd_err_index[id].delete();
      end
      aw_addr.delete();
      aw_beats.delete();
      aw_id.delete();
      aw_done_beats = 0;
      b_id.delete();
      b_due.delete();
      b_err.delete();
    endfunction

    task run();
      vif.arready <= 0;
      vif.rvalid  <= 0;
      vif.awready <= 0;
      vif.wready  <= 0;
      vif.bvalid  <= 0;
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (in_reset) begin
          reset_state();
          vif.arready <= 0;
          vif.rvalid  <= 0;
          vif.awready <= 0;
          vif.wready  <= 0;
          vif.bvalid  <= 0;
        end else begin
          step_read();
          step_write();
        end
      end
    endtask

    // Read address and data channels
    task step_read();
      int unsigned ready_ids[$];
      int unsigned id;
      longint unsigned lo;
      logic [127:0] beat;
      int unsigned outstanding;

      if (vif.arvalid && vif.arready) begin
        id = vif.arid;
        lo = vif.araddr;
        check(vif.arburst == 2'b01, "read burst is INCR");
        check(vif.arsize == 3'd4, "read beat is 16 bytes");
        check(vif.arlen <= 8'd15, "read burst at most 16 beats");
        check(vif.arcache == 4'b0011 && vif.arprot == 3'b000, "read cache and protection");
        check((lo >> 8) == ((lo + 16 * (vif.arlen + 1) - 1) >> 8), $sformatf(
              "read burst at %h stays in 256 bytes", lo));
        check(lo[3:0] == 4'h0, "read burst is beat aligned");
        rd_err_index[id].push_back(take_read_error(id, lo, lo + 16 * (vif.arlen + 1)));
        rd_err[id].push_back(rd_err_index[id][$] >= 0);
        if (trace)
          $display(
              "mem %0d: read id %0d addr %h beats %0d%s",
              cycle,
              id,
              lo,
              vif.arlen + 1,
              rd_err[id][$] ? " error" : ""
          );
        if (track_reads) begin
          int region = find_region(lo);
          if (region >= 0 && read_first[region] == 0) read_first[region] = cycle;
        end
        rd_addr[id].push_back(lo);
        rd_beats[id].push_back(vif.arlen + 1);
        rd_first_beats[id].push_back(vif.arlen + 1);
        rd_due[id].push_back(cycle + read_latency + $urandom_range(read_jitter, 0));
        outstanding = rd_addr[id].size();
        if (outstanding > max_outstanding[id]) max_outstanding[id] = outstanding;
        reads_issued++;
      end
      vif.arready <= ($urandom_range(99, 0) < arready_percent);

      if (vif.rvalid && !vif.rready) return;
      if (vif.rvalid && vif.rready) begin
        id = vif.rid;
        read_bytes += 16;
        if (!rd_err[id][0]) note_read_okay(id, rd_addr[id][0]);
        rd_addr[id][0] += 16;
        rd_beats[id][0]--;
        if (rd_beats[id][0] == 0) begin
          if (rd_err[id][0])
            note_read_failed(rd_err_index[id][0], id, rd_addr[id][0] - 16 * rd_first_beats[id][0],
                             rd_first_beats[id][0]);
          void'(rd_addr[id].pop_front());
          void'(rd_beats[id].pop_front());
          void'(rd_first_beats[id].pop_front());
          void'(rd_due[id].pop_front());
          void'(rd_err[id].pop_front());
          void'(rd_err_index[id].pop_front());
        end
      end

      // Pick any ID whose oldest burst is due, so IDs interleave
      for (int i = 0; i < NUM_IDS; i++) begin
        if (rd_due[i].size() > 0 && rd_due[i][0] <= cycle) ready_ids.push_back(i);
      end
      if (ready_ids.size() == 0 || $urandom_range(99, 0) < rgap_percent) begin
        vif.rvalid <= 0;
        return;
      end
      id = ready_ids[$urandom_range(ready_ids.size()-1, 0)];
      for (int i = 0; i < 16; i++) beat[8*i+:8] = peek(rd_addr[id][0] + i);
      vif.rvalid <= 1;
      vif.rid <= id;
      vif.rdata <= beat;
      vif.rresp <= rd_err[id][0] ? 2'b10 : 2'b00;
      vif.rlast <= (rd_beats[id][0] == 1);
    endtask

    // Write address, data and response channels
    task step_write();
      longint unsigned addr;
      int region;
      if (vif.awvalid && vif.awready) begin
        addr = vif.awaddr;
        check(vif.awburst == 2'b01, "write burst is INCR");
        check(vif.awsize == 3'd4, "write beat is 16 bytes");
        check(vif.awlen <= 8'd15, "write burst at most 16 beats");
        check(vif.awcache == 4'b0011 && vif.awprot == 3'b000, "write cache and protection");
        check(addr[3:0] == 4'h0, "write burst is beat aligned");
        check((addr >> 8) == ((addr + 16 * (vif.awlen + 1) - 1) >> 8), $sformatf(
              "write burst at %h stays in 256 bytes", addr));
        aw_addr.push_back(addr);
        aw_beats.push_back(vif.awlen + 1);
        aw_id.push_back(vif.awid);
        writes_issued++;
      end
      vif.awready <= ($urandom_range(99, 0) < awready_percent);

      if (vif.wvalid && vif.wready) begin
        check(aw_addr.size() > 0, "write data follows its address");
        if (aw_addr.size() > 0) begin
          addr = aw_addr[0] + 16 * aw_done_beats;
          for (int i = 0; i < 16; i++) begin
            if (vif.wstrb[i]) begin
              region = find_region(addr + i);
              check(region >= 0, $sformatf("write at %h inside a record buffer", addr + i));
              check(!written.exists(addr + i), $sformatf("byte %h written once", addr + i));
              if (region >= 0) begin
                if (allow_first[region] == 0) allow_first[region] = cycle;
                allow_last[region] = cycle;
              end
              written[addr+i] = 1;
              last_progress = cycle;
              data[addr+i] = vif.wdata[8*i+:8];
              write_bytes++;
            end
          end
          if (trace) $display("mem %0d: write addr %h strobe %h", cycle, addr, vif.wstrb);
          aw_done_beats++;
          check(vif.wlast == (aw_done_beats == aw_beats[0]), "WLAST on the last beat");
          if (aw_done_beats == aw_beats[0]) begin
            b_id.push_back(aw_id[0]);
            b_due.push_back(cycle + write_latency);
            b_err.push_back(take_write_error(aw_addr[0], aw_addr[0] + 16 * aw_beats[0]));
            void'(aw_addr.pop_front());
            void'(aw_beats.pop_front());
            void'(aw_id.pop_front());
            aw_done_beats = 0;
          end
        end
      end
      vif.wready <= ($urandom_range(99, 0) < wready_percent);

      if (vif.bvalid && vif.bready) begin
        void'(b_id.pop_front());
        void'(b_due.pop_front());
        void'(b_err.pop_front());
      end
      if (vif.bvalid && !vif.bready) return;
      if (b_due.size() > 0 && b_due[0] <= cycle) begin
        vif.bvalid <= 1;
        vif.bid <= b_id[0];
        vif.bresp <= b_err[0] ? 2'b10 : 2'b00;
      end else begin
        vif.bvalid <= 0;
      end
    endtask
  endclass

  // AXI4-Lite register driver; one access at a time, shared by the test threads
  class nel_reg_driver;
    virtual nel_axil_if vif;
    int unsigned max_delay = 3;
    bit busy;

    function new(virtual nel_axil_if vif);
      this.vif = vif;
    endfunction

    task idle();
      vif.awvalid <= 0;
      vif.wvalid  <= 0;
      vif.bready  <= 0;
      vif.arvalid <= 0;
      vif.rready  <= 0;
      vif.awprot  <= 0;
      vif.arprot  <= 0;
      vif.wstrb   <= 4'hF;
      busy = 0;
    endtask

    task lock();
      while (busy) @(posedge vif.clk);
      busy = 1;
    endtask

    task write(logic [11:0] addr, logic [31:0] value, logic [3:0] strobe = 4'hF);
      bit aw_done = 0;
      bit w_done = 0;
      lock();
      vif.awvalid <= 1;
      vif.awaddr  <= addr;
      vif.wvalid  <= 1;
      vif.wdata   <= value;
      vif.wstrb   <= strobe;
      vif.bready  <= 1;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk);
        if (vif.awvalid && vif.awready) begin
          aw_done = 1;
          vif.awvalid <= 0;
        end
        if (vif.wvalid && vif.wready) begin
          w_done = 1;
          vif.wvalid <= 0;
        end
      end
      while (!vif.bvalid) @(posedge vif.clk);
      check(vif.bresp == 2'b00, $sformatf("write of %h answered OKAY", addr));
      @(posedge vif.clk);
      vif.bready <= 0;
      repeat ($urandom_range(max_delay, 0)) @(posedge vif.clk);
      busy = 0;
    endtask

    task read(logic [11:0] addr, output logic [31:0] value);
      lock();
      vif.arvalid <= 1;
      vif.araddr  <= addr;
      vif.rready  <= 1;
      do @(posedge vif.clk); while (!vif.arready);
      vif.arvalid <= 0;
      while (!vif.rvalid) @(posedge vif.clk);
      value = vif.rdata;
      check(vif.rresp == 2'b00, $sformatf("read of %h answered OKAY", addr));
      @(posedge vif.clk);
      vif.rready <= 0;
      repeat ($urandom_range(max_delay, 0)) @(posedge vif.clk);
      busy = 0;
    endtask

    task push_job(nel_job job);
      write(REG_CMD_BS_LO, job.bs_addr[31:0]);
      write(REG_CMD_BS_HI, 32'(job.bs_addr >> 32));
      write(REG_CMD_BS_LEN, job.bs_len);
      write(REG_CMD_REC_LO, job.rec_addr[31:0]);
      write(REG_CMD_REC_HI, 32'(job.rec_addr >> 32));
      write(REG_CMD_REC_SIZE, job.rec_size);
      write(REG_CMD_TAG, job.tag);
      write(REG_CMD_PUSH, 32'h1);
    endtask
  endclass

  // Completion as read from the registers
  class nel_completion;
    int unsigned tag;
    int unsigned error;
    int unsigned engine;
    int unsigned err_ctu;
    int unsigned bytes;
    int unsigned bin_count;
    int unsigned cycles;
    int unsigned rec_bytes;
  endclass

  // Builds jobs from manifests and from the model's encoder, loads their bytes into memory
  class nel_streams;
    nel_mem          mem;
    longint unsigned rec_next       = REC_BASE;
    int unsigned     next_tag       = 0;
    bit              rec_skew;
    string           block_records;
    string           block_summary;
    string           block_record_bins;

    function new(nel_mem mem);
      this.mem = mem;
    endfunction

    // Give a job a fresh record buffer and tag
    function void place(nel_job job);
      // Start the buffer at a 64-byte step within its page when asked, to move the burst boundaries
      job.rec_addr = rec_next + (rec_skew ? 64 * ((next_tag * 37 + 11) % 64) : 0);
      job.tag = next_tag & 16'hFFFF;
      next_tag++;
      rec_next = (job.rec_addr + 64'(job.rec_size) + 4095) & ~64'hFFF;
      job.region = mem.allow(job.rec_addr, job.rec_addr + job.rec_size);
    endfunction

    // Read a binary file into a byte queue
    static function bit read_bytes(string path, ref byte unsigned bytes[$]);
      int fd;
      int c;
      fd = $fopen(path, "rb");
      if (fd == 0) return 0;
      c = $fgetc(fd);
      while (c >= 0) begin
        bytes.push_back(c[7:0]);
        c = $fgetc(fd);
      end
      $fclose(fd);
      return 1;
    endfunction

    // Expected words of every job, from the model's record file
    static function bit load_records(string path, nel_job jobs[$]);
      int fd;
      string line;
      int index = -1;
      int number;
      logic [63:0] word;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while ($fgets(
          line, fd
      )) begin
        if (line.len() == 0) continue;
        if (line.substr(0, 0) == "#") begin
          if ($sscanf(line, "# job %d", number) == 1) index = number;
          else if (index >= 0 && index < jobs.size())
            jobs[index].exp_hdr_words = jobs[index].exp_words.size();
          continue;
        end
        if (index < 0 || index >= jobs.size()) continue;
        if ($sscanf(line, "%h", word) == 1) jobs[index].exp_words.push_back(word);
      end
      $fclose(fd);
      return 1;
    endfunction

    // Record bin counts of every job, from the model's record bin file
    static function bit load_record_bins(string path, nel_job jobs[$]);
      int fd;
      string line;
      int index = -1;
      int number;
      int unsigned offset;
      longint count;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while ($fgets(
          line, fd
      )) begin
        if (line.len() == 0) continue;
        if (line.substr(0, 0) == "#") begin
          if ($sscanf(line, "# job %d", number) == 1) index = number;
          continue;
        end
        if (index < 0 || index >= jobs.size()) continue;
        if ($sscanf(line, "%d %d", offset, count) == 2) jobs[index].exp_dates.push_back(count);
      end
      $fclose(fd);
      return 1;
    endfunction

    // Every name and value pair after the job number of a summary line
    static function void summary_fields(string line, ref longint stats[string]);
      string words[$];
      string word = "";
      for (int i = 0; i <= line.len(); i++) begin
        if (i == line.len() || line[i] == " " || line[i] == "\t" || line[i] == "\n") begin
          if (word.len() > 0) words.push_back(word);
          word = "";
        end else begin
          word = {word, line.substr(i, i)};
        end
      end
      for (int i = 2; i + 1 < words.size(); i += 2) begin
        string value = words[i+1];
        if (value.len() > 2 && value.substr(0, 1) == "0x")
          stats[words[i]] = value.substr(2, value.len() - 1).atohex();
        else stats[words[i]] = value.atoi();
      end
    endfunction

    // Expected completions, from the model's summary lines
    static function bit load_summary(string path, nel_job jobs[$]);
      int fd;
      string line;
      int number;
      int unsigned error, err_ctu, bin_count, rec_bytes;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while ($fgets(
          line, fd
      )) begin
        if ($sscanf(
                line,
                "job %d error 0x%h err_ctu 0x%h bins %d rec_bytes %d",
                number,
                error,
                err_ctu,
                bin_count,
                rec_bytes
            ) == 5 && number < jobs.size()) begin
          summary_fields(line, jobs[number].model_stats);
          jobs[number].exp_known = 1;
          jobs[number].exp_error = error;
          jobs[number].exp_err_ctu = err_ctu;
          jobs[number].exp_bin_count = bin_count;
          jobs[number].exp_rec_bytes = rec_bytes;
        end
      end
      $fclose(fd);
      return 1;
    endfunction

    // Manifest lines: stream PATH BASE, records PATH, summary PATH, record_bins PATH,
    // job OFFSET LENGTH SIZE NAME, and group_abort INDEX for each job of the block whose
    // segment the model's bin trace ends inside an aligned group
    function void load_manifest(string manifest, ref nel_job jobs[$]);
      int fd;
      string line;
      string path;
      string name;
      longint unsigned base;
      int unsigned offset, length, size;
      int unsigned aborted;
      nel_job block[$];
      byte unsigned bytes[$];
      int unsigned block_index = 0;
      fd = $fopen(manifest, "r");
      check(fd != 0, $sformatf("manifest %s opens", manifest));
      if (fd == 0) return;
      while ($fgets(
          line, fd
      )) begin
        if ($sscanf(line, "stream %s %h", path, base) == 2) begin
          if (block.size() > 0) block_index++;
          finish_block(block, jobs);
          block_record_bins = "";
          bytes.delete();
          check(read_bytes(path, bytes), $sformatf("stream %s opens", path));
          mem.load(base, bytes);
        end else if ($sscanf(line, "records %s", path) == 1) begin
          block_records = path;
        end else if ($sscanf(line, "summary %s", path) == 1) begin
          block_summary = path;
        end else if ($sscanf(line, "record_bins %s", path) == 1) begin
          block_record_bins = path;
        end else if ($sscanf(line, "group_abort %d", aborted) == 1) begin
          check(aborted < block.size(), $sformatf("group_abort %0d names a job of its block", aborted));
          if (aborted < block.size()) block[aborted].exp_group_abort = 1;
        end else if ($sscanf(line, "job %d %d %d %s", offset, length, size, name) == 4) begin
          nel_job job = new();
          job.bs_addr = base + offset;
          job.bs_len = length;
          job.rec_size = size;
          job.name = name;
          job.block = block_index;
          block.push_back(job);
        end
      end
      finish_block(block, jobs);
      $fclose(fd);
    endfunction

    function void finish_block(ref nel_job block[$], ref nel_job jobs[$]);
      if (block.size() == 0) return;
      check(load_records(block_records, block), $sformatf("records %s open", block_records));
      check(load_summary(block_summary, block), $sformatf("summary %s opens", block_summary));
      if (block_record_bins != "")
        check(load_record_bins(block_record_bins, block), $sformatf(
              "record bins %s open", block_record_bins));
      foreach (block[i]) begin
        check(block[i].exp_known, $sformatf("%s has a model completion", block[i].name));
        jobs.push_back(block[i]);
      end
      block.delete();
    endfunction

    // Decode the model's current encoder output into jobs placed at base
    function void load_model_stream(longint unsigned base, int max_width, int max_height,
                                    string name, ref nel_job jobs[$]);
      byte unsigned bytes[$];
      int count;
      int value;
      int index = 0;
      value = nelmodel_stream_byte(0);
      while (value >= 0) begin
        bytes.push_back(value[7:0]);
        index++;
        value = nelmodel_stream_byte(index);
      end
      mem.load(base, bytes);
      count = nelmodel_decode(base, max_width, max_height);
      $display("%s: %0d bytes, %0d access units", name, bytes.size(), count);
      check(count > 0, $sformatf("%s: model finds access units", name));
      for (int j = 0; j < count; j++) begin
        nel_job job = new();
        int words;
        job.bs_addr = base + nelmodel_job_start(j);
        job.bs_len = nelmodel_job_length(j);
        job.name = $sformatf("%s_au%0d", name, j);
        job.exp_known = 1;
        job.exp_error = nelmodel_job_error(j);
        job.exp_err_ctu = nelmodel_job_err_ctu(j);
        job.exp_bin_count = nelmodel_job_bins(j);
        words = nelmodel_job_words(j, 0);
        for (int w = 0; w < words; w++) job.exp_words.push_back(nelmodel_job_word(j, 0, w));
        job.exp_hdr_words = words;
        words = nelmodel_job_words(j, 1);
        for (int w = 0; w < words; w++) job.exp_words.push_back(nelmodel_job_word(j, 1, w));
        for (int w = 0; w < words; w += 1 + job.exp_words[job.exp_hdr_words+w][19:8])
          job.exp_dates.push_back(nelmodel_job_word_bins(j, w));
        job.model_stats[nel_rice_cov_pkg::RICE_MAX] = nelmodel_job_rice_max(j);
        job.model_stats[nel_rice_cov_pkg::STAT_MAX] = nelmodel_job_stat_coeff_max(j);
        job.model_stats[nel_rice_cov_pkg::RICE_ABOVE4] = nelmodel_job_rice_starts_above4(j);
        job.model_stats[nel_align_cov_pkg::ALIGNED_GROUPS] = nelmodel_job_aligned_groups(j);
        job.exp_rec_bytes = 8 * job.exp_words.size();
        job.rec_size = ((job.exp_rec_bytes * 5 / 4) + 4096 + 63) & ~32'h3F;
        jobs.push_back(job);
      end
    endfunction
  endclass

  // Tile spacing drawn by the random tests
  typedef enum int {
    SPACING_ANY,
    SPACING_UNIFORM,
    SPACING_NONUNIFORM
  } spacing_e;

  // Stream parameters for the model's random-syntax encoder, one per encoder option
  class nel_random_stream;
    rand int unsigned log2_ctb;
    rand int unsigned log2_min_cb;
    rand int unsigned log2_min_tb;
    rand int unsigned log2_max_tb;
    rand int unsigned depth_intra;
    rand int unsigned depth_inter;
    rand int unsigned width_units;
    rand int unsigned height_units;
    bit               narrow;
    rand int unsigned tile_cols;
    rand int unsigned tile_rows;
    bit               uniform;
    bit               wpp;
    rand int unsigned slices;
    bit               dep_slices;
    bit               pcm;
    rand int unsigned pcm_min;
    rand int unsigned pcm_max;
    rand int unsigned pcm_bits_luma;
    rand int unsigned pcm_bits_chroma;
    bit               tskip;
    bit               scaling;
    bit               tq_bypass;
    bit               sdh;
    bit               cu_qp_delta;
    bit               sao;
    bit               amp;
    bit               escapes;
    bit               zero_words;
    bit               epb_start;
    rand int unsigned density;
    rand int          qp;
    int unsigned      bitdepth;
    rand int unsigned frames;
    bit               inter;
    int unsigned      seed;
    int unsigned      width;
    int unsigned      height;
    bit               inter_mode;
    bit               format_mode;
    bit               ts_tools_mode;
    bit               rice_mode;
    bit               align_mode;
    int unsigned      chroma_format    = 1;
    bit               range_ext;
    spacing_e         spacing_mode     = SPACING_ANY;
    int unsigned      draw_state;

    constraint block_c {
      log2_ctb inside {[4 : 6]};
      log2_min_cb inside {[3 : 6]};
      log2_min_cb <= log2_ctb;
      log2_min_tb inside {[2 : 5]};
      log2_min_tb < log2_min_cb;
      log2_max_tb inside {[2 : 5]};
      log2_max_tb >= log2_min_tb;
      log2_max_tb <= log2_ctb;
      depth_intra inside {[0 : 4]};
      depth_inter inside {[0 : 4]};
      depth_intra <= log2_ctb - log2_min_tb;
      depth_inter <= log2_ctb - log2_min_tb;
    }
    constraint size_c {
      width_units inside {[1 : 32]};
      height_units inside {[1 : 20]};
      (width_units << log2_min_cb) <= 256;
      (height_units << log2_min_cb) <= 160;
      narrow -> (width_units << log2_min_cb) <= (1 << log2_ctb);
    }
    constraint layout_c {
      tile_cols inside {[1 : 4]};
      tile_rows inside {[1 : 3]};
      ((tile_cols - 1) << log2_ctb) < (width_units << log2_min_cb);
      ((tile_rows - 1) << log2_ctb) < (height_units << log2_min_cb);
      // ffmpeg rejects some streams with tiles and wavefronts together, which Main excludes
      wpp -> (tile_cols == 1 && tile_rows == 1);
      narrow -> wpp;
      (spacing_mode == SPACING_UNIFORM) -> uniform;
      (spacing_mode == SPACING_NONUNIFORM) -> (!uniform && (tile_cols > 1 || tile_rows > 1));
      slices inside {[1 : 6]};
    }
    constraint pcm_c {
      pcm_min inside {[3 : 5]};
      pcm_min >= log2_min_cb || pcm_min == 5;
      pcm_min <= log2_ctb;
      pcm_max inside {[3 : 5]};
      pcm_max >= pcm_min;
      pcm_max <= log2_ctb;
      pcm_bits_luma inside {[1 : 10]};
      pcm_bits_chroma inside {[1 : 10]};
      pcm_bits_luma <= bitdepth;
      pcm_bits_chroma <= bitdepth;
    }
    constraint content_c {
      density inside {[3 : 95]};
      qp inside {[-12 : 51]};
      bitdepth == 8 -> qp >= 0;
      inter -> frames inside {[2 : 3]};
      !inter -> frames inside {[1 : 2]};
    }

    // Draw one flag from the seed with xorshift, so both simulators draw the same flags
    function bit draw(int unsigned percent);
      draw_state ^= draw_state << 13;
      draw_state ^= draw_state >> 17;
      draw_state ^= draw_state << 5;
      return draw_state % 100 < percent;
    endfunction

    // Draw a value below count from the same sequence
    function int unsigned pick(int unsigned count);
      draw_state ^= draw_state << 13;
      draw_state ^= draw_state >> 17;
      draw_state ^= draw_state << 5;
      return draw_state % count;
    endfunction

    // Draw the independent flags before solving, because the solver leans to one value of each
    function void pre_randomize();
      draw_state = seed * 32'h9E37_79B9 + 1;
      narrow = spacing_mode != SPACING_NONUNIFORM && draw(15);
      wpp = narrow || (spacing_mode != SPACING_NONUNIFORM && draw(50));
      uniform = spacing_mode == SPACING_UNIFORM || (spacing_mode == SPACING_ANY && draw(50));
      dep_slices = draw(50);
      pcm = draw(50);
      tskip = draw(50);
      scaling = draw(40);
      tq_bypass = draw(30);
      sdh = draw(70);
      cu_qp_delta = draw(50);
      sao = draw(70);
      amp = draw(50);
      escapes = draw(30);
      zero_words = draw(25);
      epb_start = draw(30);
      bitdepth = draw(40) ? 10 : 8;
      inter = inter_mode;

      // Draw the chroma format and bit depth after every earlier draw, so the streams of the
      // seeds without format_mode stay as they were
      chroma_format = 1;
      range_ext = 0;
      if (format_mode) begin
        chroma_format = 1 + pick(3);
        bitdepth = 8 + pick(5);
        range_ext = draw(30);
      end
    endfunction

    function void post_randomize();
      width  = width_units << log2_min_cb;
      height = height_units << log2_min_cb;

      // Widen the QP and PCM bit depths to the drawn bit depth; the constraints hold the
      // Main 10 ranges, which the solver keeps unchanged for the earlier seeds
      if (format_mode) begin
        int unsigned offset = 6 * (bitdepth - 8);
        qp = int'(pick(52 + offset)) - int'(offset);
        pcm_bits_luma = 1 + pick(bitdepth);
        pcm_bits_chroma = 1 + pick(bitdepth);
      end
    endfunction

    // The encoder command line that makes the same stream
    function string describe();
      return $sformatf(
          {
            "nelmodel encode --seed %0d --width %0d --height %0d --ctb %0d --min-cb %0d",
            " --min-tb %0d --max-tb %0d --depth-intra %0d --depth-inter %0d --tiles %0d %0d",
            "%s%s --slices %0d%s%s --pcm-sizes %0d %0d --pcm-bits %0d %0d%s%s%s%s%s%s%s%s%s%s",
            " --density %0d --qp %0d --bitdepth %0d --frames %0d%s%s%s%s%s"
          },
          seed,
          width,
          height,
          1 << log2_ctb,
          log2_min_cb,
          log2_min_tb,
          log2_max_tb,
          depth_intra,
          depth_inter,
          tile_cols,
          tile_rows,
          uniform ? "" : " --nonuniform",
          wpp ? " --wpp" : "",
          slices,
          dep_slices ? " --dep-slices" : "",
          pcm ? " --pcm" : "",
          pcm_min,
          pcm_max,
          pcm_bits_luma,
          pcm_bits_chroma,
          tskip ? " --tskip" : "",
          scaling ? " --scaling" : "",
          tq_bypass ? " --bypass" : "",
          sdh ? "" : " --no-sdh",
          cu_qp_delta ? " --qp-delta" : "",
          sao ? "" : " --no-sao",
          amp ? " --amp" : "",
          escapes ? " --escapes" : "",
          zero_words ? " --zero-words" : "",
          epb_start ? " --epb-start" : "",
          density,
          qp,
          bitdepth,
          frames,
          inter ? " --inter" : "",
          format_mode ? $sformatf(" --chroma %0d%s", chroma_format, range_ext ? " --range-ext" : "") : "",
          ts_tools_mode ? " --random-ts-tools" : "",
          rice_mode ? " --random-rice" : "",
          align_mode ? " --random-align" : ""
      );
    endfunction

    function void set(string name, int value);
      check(nelmodel_param(name, value) == 0, $sformatf("model knows encoder option %s", name));
    endfunction

    // Run the encoder; returns the stream length or a negative value
    function int encode();
      nelmodel_params_reset(seed);
      set("width", width);
      set("height", height);
      set("log2_ctb", log2_ctb);
      set("log2_min_cb", log2_min_cb);
      set("log2_min_tb", log2_min_tb);
      set("log2_max_tb", log2_max_tb);
      set("max_th_intra", depth_intra);
      set("max_th_inter", depth_inter);
      set("tile_cols", tile_cols);
      set("tile_rows", tile_rows);
      set("uniform", uniform);
      set("wpp", wpp);
      set("slices", slices);
      set("dep_slices", dep_slices);
      set("pcm", pcm);
      set("pcm_min", pcm_min);
      set("pcm_max", pcm_max);
      set("pcm_bits_luma", pcm_bits_luma);
      set("pcm_bits_chroma", pcm_bits_chroma);
      set("tskip", tskip);
      set("scaling", scaling);
      set("tq_bypass", tq_bypass);
      set("sdh", sdh);
      set("cu_qp_delta", cu_qp_delta);
      set("sao", sao);
      set("amp", amp);
      set("escapes", escapes);
      set("zero_words", zero_words);
      set("epb_start", epb_start);
      set("density", density);
      set("qp", qp);
      set("bitdepth", bitdepth);
      set("frames", frames);
      set("inter", inter);
      if (format_mode) begin
        set("chroma", chroma_format);
        set("range_ext", range_ext);
      end

      // The encoder draws each transform-skip tool from the stream seed
      if (ts_tools_mode) set("random_ts_tools", 1);

      // The encoder draws persistent Rice adaptation from the stream seed
      if (rice_mode) set("random_rice", 1);

      // The encoder draws bypass alignment from the stream seed
      if (align_mode) set("random_align", 1);
      return nelmodel_encode_params();
    endfunction
  endclass

  // Compares completions and record buffers with the model and checks the CTU section
  class nel_scoreboard;
    nel_mem      mem;
    int unsigned num_engines;
    int unsigned compared_words;
    int unsigned compared_jobs;
    int unsigned next_tag_index;
    int unsigned engine_jobs    [16];

    // Job each engine took last
    nel_job      engine_last_job [16];

    function new(nel_mem mem, int unsigned num_engines);
      this.mem = mem;
      this.num_engines = num_engines;
    endfunction

    function void compare(nel_job job, nel_completion done);
      int unsigned mismatches = 0;
      bit expect_read_error;
      check(done.tag == job.tag, $sformatf(
            "%s: completion tag %0d in submission order, expected %0d", job.name, done.tag, job.tag
            ));
      if (done.engine < 16) engine_jobs[done.engine]++;
      check(done.engine < num_engines || done.engine == 15, $sformatf(
            "%s: engine %0d exists", job.name, done.engine));
      expect_read_error = job.read_error ||
          (job.bs_read_error && !discarded_read_error(job, done));
      if (done.engine < num_engines) engine_last_job[done.engine] = job;
      if (expect_read_error) begin
        check(done.error == ERR_AXI_READ, $sformatf(
              "%s: read error reported, got %h", job.name, done.error));
        check(done.err_ctu == 32'hFFFF_FFFF, $sformatf("%s: read error not tied to a CTU", job.name
              ));
        if (job.bs_read_error) check_read_stop(job, done);
        check_ctu_section(job, done, 0);
        compared_jobs++;
        return;
      end
      if (job.rec_short) begin
        check_overflow(job, done);
        return;
      end
      if (job.write_error) begin
        check(done.error == ERR_AXI_WRITE, $sformatf(
              "%s: write error reported, got %h", job.name, done.error));
        check(done.err_ctu == 32'hFFFF_FFFF, $sformatf("%s: write error not tied to a CTU",
                                                       job.name));
        check(done.rec_bytes <= job.rec_size, $sformatf(
              "%s: %0d record bytes written in a %0d-byte buffer", job.name, done.rec_bytes,
              job.rec_size));
        compared_jobs++;
        return;
      end
      if (job.dependent_gap) begin
        check_dependent_gap(job, done);
        compared_jobs++;
        return;
      end
      if (job.exp_known) begin
        check(done.error == job.exp_error, $sformatf(
              "%s: error %h, model %h", job.name, done.error, job.exp_error));
        check(done.err_ctu == job.exp_err_ctu, $sformatf(
              "%s: error CTU %h, model %h", job.name, done.err_ctu, job.exp_err_ctu));
        check(done.bin_count == job.exp_bin_count, $sformatf(
              "%s: bins %0d, model %0d", job.name, done.bin_count, job.exp_bin_count));
        check(done.rec_bytes == job.exp_rec_bytes, $sformatf(
              "%s: record bytes %0d, model %0d", job.name, done.rec_bytes, job.exp_rec_bytes));
        if (job.exp_error == 0)
          check(done.bytes == job.bs_len, $sformatf(
                "%s: bytes scanned %0d, access unit %0d", job.name, done.bytes, job.bs_len));
        if (job.exp_error >= 8'h11 && job.exp_error <= 8'h18) begin
          int unsigned past = 0;
          check(done.engine == 15 && done.bin_count == 0 && done.cycles == 0, $sformatf(
                "%s: header error not dispatched", job.name));

          // Check that nothing follows the header records kept before the error
          for (int unsigned a = job.exp_rec_bytes; a < job.rec_size; a++)
          if (mem.written.exists(job.rec_addr + a)) past++;
          check(past == 0, $sformatf(
                "%s: %0d bytes written after the %0d bytes of header records kept", job.name, past,
                job.exp_rec_bytes));
        end
      end
      job.got_words.delete();
      foreach (job.exp_words[i]) begin
        logic [63:0] got = mem.peek_word(job.rec_addr + 8 * i);
        job.got_words.push_back(got);
        if (got !== job.exp_words[i]) begin
          if (mismatches < 8)
            $display(
                "%s: record word %0d (%s) is %h, model %h",
                job.name,
                i,
                i < job.exp_hdr_words ? "header" : "ctu",
                got,
                job.exp_words[i]
            );
          mismatches++;
        end
        compared_words++;
      end
      check(mismatches == 0, $sformatf(
            "%s: %0d of %0d record words differ", job.name, mismatches, job.exp_words.size()));
      job.words_match = mismatches == 0;

      job.got_error = done.error;
      job.completion_match = job.exp_known && done.error == job.exp_error &&
          done.bin_count == job.exp_bin_count && done.err_ctu == job.exp_err_ctu &&
          done.rec_bytes == job.exp_rec_bytes;

      // Keep the words only for the transform-skip, Rice and alignment cover points, which read
      // them after the run
      if (!job.words_match || !(nel_ts_cov_pkg::nel_ts_cover::wants(job.got_words) ||
                                nel_rice_cov_pkg::nel_rice_cover::wants(job.got_words) ||
                                nel_align_cov_pkg::nel_align_cover::wants(job.got_words)))
        job.got_words.delete();
      check_ctu_section(job, done, job.exp_known && job.exp_error == 0);
      compared_jobs++;
    endfunction

    // A job whose dependent segment follows a segment that the access unit left out. The model
    // skips that segment and the block decodes it, so every record is compared with the model's
    // but the dependent segment's: those up to the model's first slice end record, and those
    // after the dependent segment's slice end record, which are the later segments and the
    // picture end record. The completion's error, error CTU and bytes are the model's. The
    // dependent segment's records are held to the CTU-section rules, with no record of a CTU
    // from the first missing one up to the segment's first CTU, and to a slice end record that
    // names the segment and its first CTU.
    // Compare count model words from word first with the words written from addr, and show the
    // first eight mismatches of the job
    function void compare_words(nel_job job, longint unsigned addr, int unsigned first,
                                int unsigned count, string where, ref int unsigned mismatches);
      for (int unsigned i = first; i < first + count; i++) begin
        logic [63:0] got = mem.peek_word(addr + 8 * (i - first));
        if (got !== job.exp_words[i]) begin
          if (mismatches < 8)
            $display("%s: record word %0d%s is %h, model %h", job.name, i - first, where, got,
                     job.exp_words[i]);
          mismatches++;
        end
        compared_words++;
      end
    endfunction

    function void check_dependent_gap(nel_job job, nel_completion done);
      int unsigned w = job.exp_hdr_words;
      int unsigned head_words, tail_start = 0, segments = 0, ends = 0;
      int unsigned mismatches = 0, gap_records = 0;
      int unsigned dependent_first = 32'hFFFF_FFFF;
      int unsigned end_status = 0;
      longint unsigned addr, tail_addr = 0, stop = job.rec_addr + done.rec_bytes;
      logic [63:0] last_word = 0;
      check(done.error == 8'h0A && job.exp_error == 8'h0A, $sformatf(
            "%s: error %h, model %h, both MISSING_CTU", job.name, done.error, job.exp_error));
      check(done.err_ctu == job.exp_err_ctu, $sformatf(
            "%s: first missing CTU %0d, model %0d", job.name, done.err_ctu, job.exp_err_ctu));
      check(done.bytes == job.bs_len, $sformatf(
            "%s: bytes scanned %0d, access unit %0d", job.name, done.bytes, job.bs_len));
      check(done.engine < num_engines, $sformatf("%s: dispatched, engine %0d", job.name,
                                                 done.engine));
      check(done.bin_count >= job.exp_bin_count, $sformatf(
            "%s: bins %0d, at least the model's %0d without the dependent segment", job.name,
            done.bin_count, job.exp_bin_count));

      // Take the dependent segment's first CTU from the model's second slice segment record
      for (int unsigned h = 0; h < job.exp_hdr_words; h += 1 + job.exp_words[h][19:8]) begin
        if (job.exp_words[h][7:0] != 8'h04) continue;
        if (segments == 1) dependent_first = job.exp_words[h][37:20];
        segments++;
      end
      check(segments >= 2 && dependent_first > job.exp_err_ctu, $sformatf(
            "%s: model has a second slice segment record, at CTU %0d past the gap", job.name,
            dependent_first));

      // Find the model's first two slice end records
      while (w < job.exp_words.size()) begin
        if (job.exp_words[w][7:0] == nel_record_pkg::REC_SLICE_END) begin
          ends++;
          if (ends == 1) head_words = w + 2;
          if (ends == 2) tail_start = w + 2;
        end
        w += 1 + job.exp_words[w][19:8];
      end
      check(ends >= 2 && tail_start < job.exp_words.size(), $sformatf(
            "%s: model has slice end records of the first two segments and records after them",
            job.name));
      if (ends < 2 || tail_start >= job.exp_words.size()) return;

      // Compare up to and including the first slice end record
      check(done.rec_bytes >= 8 * head_words, $sformatf(
            "%s: %0d record bytes hold the model's %0d up to the gap", job.name, done.rec_bytes,
            8 * head_words));
      compare_words(job, job.rec_addr, 0, head_words, "", mismatches);

      // Walk the dependent segment's records up to its slice end record
      addr = job.rec_addr + 8 * head_words;
      while (addr < stop && tail_addr == 0) begin
        logic [63:0] word = mem.peek_word(addr);
        logic [63:0] next = mem.peek_word(addr + 8);
        if ((word[7:0] == nel_record_pkg::REC_CTU || word[7:0] == nel_record_pkg::REC_CTU_END) &&
            word[37:20] >= job.exp_err_ctu && word[37:20] < dependent_first)
          gap_records++;
        if (word[7:0] == nel_record_pkg::REC_SLICE_END) begin
          end_status = word[37:30];
          check(word[29:20] == 1 && next[17:0] == dependent_first, $sformatf(
                "%s: slice end record of segment %0d from CTU %0d, wanted segment 1 from CTU %0d",
                job.name, word[29:20], next[17:0], dependent_first));
          tail_addr = addr + 8 * (1 + word[19:8]);
        end
        addr += 8 * (1 + word[19:8]);
      end
      check(gap_records == 0, $sformatf("%s: %0d records of CTUs %0d to %0d in the gap", job.name,
                                        gap_records, job.exp_err_ctu, dependent_first - 1));
      check(tail_addr != 0, $sformatf("%s: slice end record of the dependent segment", job.name));

      // Compare everything after the dependent segment's slice end record
      if (tail_addr != 0) begin
        check((stop - tail_addr) / 8 == job.exp_words.size() - tail_start, $sformatf(
              "%s: %0d record words after the dependent segment, model %0d", job.name,
              (stop - tail_addr) / 8, job.exp_words.size() - tail_start));
        compare_words(job, tail_addr, tail_start, job.exp_words.size() - tail_start,
                      " after the dependent segment", mismatches);
        last_word = mem.peek_word(stop - 8);
      end
      check(mismatches == 0, $sformatf(
            "%s: %0d of the model's %0d record words outside the dependent segment differ",
            job.name, mismatches, head_words + job.exp_words.size() - tail_start));
      check(last_word[7:0] == 8'h18 && last_word[27:20] == 8'h0A &&
                last_word[45:28] == job.exp_err_ctu, $sformatf(
            "%s: picture end record %h with MISSING_CTU at CTU %0d", job.name, last_word,
            job.exp_err_ctu));
      $display(
          "%s: dependent segment after the gap decoded from CTU %0d, slice end status %h, bins %0d, model %0d without it, %0d model words compared",
          job.name, dependent_first, end_status, done.bin_count, job.exp_bin_count,
          head_words + job.exp_words.size() - tail_start);
      check_intra_modes(job, done);
      check_ctu_section(job, done, 0);
    endfunction

    // Every CU record of the job's CTU section, the dependent segment's included, must carry
    // known intra modes in range: IntraPredModeY and IntraPredModeC up to 34 and
    // intra_chroma_pred_mode up to 4, and zero modes in a PCM CU
    function void check_intra_modes(nel_job job, nel_completion done);
      longint unsigned addr = job.rec_addr + 8 * job.exp_hdr_words;
      longint unsigned stop = job.rec_addr + done.rec_bytes;
      int unsigned cus = 0, intra = 0, bad = 0, left_reads = 0;
      int ctu = -1;
      string left_list = "";
      while (addr < stop) begin
        logic [63:0] word = mem.peek_word(addr);
        logic [63:0] more[2];
        logic [5:0] luma[4], chroma[4];
        logic [2:0] chroma_syntax[4];
        int unsigned parts = 1, earlier = bad;
        if ($isunknown(word[19:0])) begin
          check(0, $sformatf("%s: record at byte %0d has an unknown type or length %h", job.name,
                             addr - job.rec_addr, word));
          return;
        end
        if (word[7:0] == nel_record_pkg::REC_CTU)
          ctu = $isunknown(word[37:20]) ? -1 : int'(word[37:20]);
        if (word[7:0] == 8'h11) begin
          cus++;

          // Count the prediction blocks that read left edge rows no CTU has written
          if (ctu == job.left_ctu && word[22:20] == 0 && word[29:28] == 0 && !word[34]) begin
            int unsigned row = 8 * word[25:23], size = 8 << word[27:26];
            string part = word[32:30] == 1 ? "NxN" : "";
            left_list = {left_list, $sformatf(" %0dx%0d%s@%0d", size, size, part, row)};
            if (row >= job.left_row || (word[32:30] == 1 && row + size / 2 >= job.left_row))
              left_reads++;
          end
          for (int p = 0; p < 4; p++) luma[p] = word[39+6*p+:6];
          more[0] = word[19:8] >= 1 ? mem.peek_word(addr + 8) : '0;
          more[1] = word[19:8] >= 2 ? mem.peek_word(addr + 16) : '0;
          chroma[0] = more[0][5:0];
          chroma_syntax[0] = more[0][8:6];
          for (int p = 1; p < 4; p++) begin
            chroma[p] = more[1][6*(p-1)+:6];
            chroma_syntax[p] = more[1][18+3*(p-1)+:3];
          end
          if (word[19:8] >= 2) parts = 4;
          if ($isunknown(word[62:20]) || $isunknown(more[0]) || $isunknown(more[1])) begin
            bad++;
          end else if (word[29:28] == 0 && word[34]) begin
            if (word[62:39] != 0) bad++;
          end else if (word[29:28] == 0) begin
            intra++;
            foreach (luma[p]) if (luma[p] > 34) bad++;
            for (int p = 0; p < parts; p++)
              if (chroma[p] > 34 || chroma_syntax[p] > 4) bad++;
          end
          if (bad != earlier && earlier < 4)
            $display("%s: CU record at byte %0d is %h, then %h %h", job.name, addr - job.rec_addr,
                     word, more[0], more[1]);
        end
        addr += 8 * (1 + word[19:8]);
      end
      check(bad == 0, $sformatf("%s: %0d intra modes of %0d CU records unknown or out of range",
                                job.name, bad, cus));
      $display("%s: %0d CU records, %0d intra, modes checked", job.name, cus, intra);
      if (job.left_ctu >= 0)
        check(left_reads > 0, $sformatf(
              "%s: CTU %0d has an intra prediction block at its left edge from row %0d, %s:%s",
              job.name, job.left_ctu, job.left_row, "intra CUs there", left_list));
      if (job.left_ctu >= 0)
        $display("%s: intra CUs at the left edge of CTU %0d (size@row):%s, %0d from row %0d",
                 job.name, job.left_ctu, left_list, left_reads, job.left_row);
    endfunction

    // Status of the model's last slice end record of a job, or -1 without one
    function int last_slice_status(nel_job job);
      int status = -1;
      int unsigned w = 0;
      while (w < job.exp_words.size()) begin
        if (job.exp_words[w][7:0] == nel_record_pkg::REC_SLICE_END)
          status = int'(job.exp_words[w][37:30]);
        w += 1 + job.exp_words[w][19:8];
      end
      return status;
    endfunction

    // An engine discards a bitstream read error with the bytes it read ahead when the segment
    // before ends on a slice data error, and does not report it. Expect the model's decode only
    // when the previous job of the engine ends on such an error in the model's records and the
    // failed burst was read again whole on the same ID with OKAY.
    function bit discarded_read_error(nel_job job, nel_completion done);
      int unsigned id;
      longint unsigned lo, hi;
      int ended;
      if (!mem.read_error_reread(job.bs_err_index, id, lo, hi)) return 0;
      if (done.engine >= num_engines || id != 1 + done.engine) return 0;
      if (engine_last_job[done.engine] == null) return 0;
      ended = last_slice_status(engine_last_job[done.engine]);
      if (!(ended >= 8'h01 && ended <= 8'h09) && !(ended >= 8'h0C && ended <= 8'h0E)) return 0;
      $display(
          "%s: bitstream read error of burst %h to %h on ID %0d discarded, as %s before it on engine %0d ends on error %h, and the burst read again with OKAY",
          job.name, lo, hi, id, engine_last_job[done.engine].name, done.engine, ended);
      return 1;
    endfunction

    // Judge a segment stopped by a bitstream read error against the model (nel_record_pkg)
    function void check_read_stop(nel_job job, nel_completion done);
      // The header section is the model's, the CTU section runs to the completion's byte count
      for (int w = 0; w < job.exp_hdr_words; w++)
        check(mem.peek_word(job.rec_addr + 8 * w) === job.exp_words[w], $sformatf(
              "%s: header word %0d is the model's", job.name, w));
      nel_record_pkg::stop_got.delete();
      nel_record_pkg::stop_exp.delete();
      for (int a = 8 * job.exp_hdr_words; a + 8 <= done.rec_bytes; a += 8)
        nel_record_pkg::stop_got.push_back(mem.peek_word(job.rec_addr + a));
      for (int w = job.exp_hdr_words; w < job.exp_words.size(); w++)
        nel_record_pkg::stop_exp.push_back(job.exp_words[w]);
      nel_record_pkg::stop_dates = job.exp_dates;
      nel_record_pkg::stop_judge(job.name, longint'(done.bin_count));
      foreach (nel_record_pkg::stop_oks[v])
        check(nel_record_pkg::stop_oks[v], nel_record_pkg::stop_whats[v]);
      if (nel_record_pkg::stop_judged && !nel_record_pkg::stop_stopped) begin
        $display("%s: bitstream read error after the last segment, %0d bins, model %0d", job.name,
                 done.bin_count, job.exp_bin_count);
        check(done.bin_count == job.exp_bin_count, $sformatf(
              "%s: no segment stopped, bins %0d, model %0d", job.name, done.bin_count,
              job.exp_bin_count));
      end
    endfunction

    // Bytes of the model's records that fit the job's buffer whole, counted from the base
    function int unsigned fitting_bytes(nel_job job);
      int unsigned words = 0;
      while (words < job.exp_words.size()) begin
        int unsigned next = words + 1 + job.exp_words[words][19:8];
        if (8 * next > job.rec_size) break;
        words = next;
      end
      return 8 * words;
    endfunction

    // A job whose records overflow its buffer: the error, and what was written is the model's start
    function void check_overflow(nel_job job, nel_completion done);
      int unsigned mismatches = 0;
      int unsigned valid = done.rec_bytes;
      check(done.error == ERR_REC_OVERFLOW, $sformatf(
            "%s: record overflow reported in %0d bytes, got %h", job.name, job.rec_size, done.error));
      check(done.err_ctu == 32'hFFFF_FFFF, $sformatf("%s: record overflow not tied to a CTU",
                                                     job.name));
      check(done.rec_bytes <= job.rec_size, $sformatf(
            "%s: %0d record bytes written in a %0d-byte buffer", job.name, done.rec_bytes,
            job.rec_size));
      if (8 * job.exp_hdr_words > job.rec_size)
        check(done.engine == 15 && done.bin_count == 0 && done.cycles == 0, $sformatf(
              "%s: header section overflow not dispatched", job.name));

      // An overflow in the CTU section stops the writing of records, not the decoding
      if (8 * job.exp_hdr_words <= job.rec_size)
        check(done.bin_count == job.exp_bin_count, $sformatf(
              "%s: bins %0d after the record overflow, model %0d with a whole buffer", job.name,
              done.bin_count, job.exp_bin_count));

      // Whole records only, up to the completion's byte count, and nothing written after them
      if (job.rec_exact) begin
        int unsigned missing = 0;
        int unsigned past = 0;
        valid = fitting_bytes(job);
        check(done.rec_bytes == valid, $sformatf(
              "%s: record bytes %0d, the whole records that fit in %0d bytes take %0d", job.name,
              done.rec_bytes, job.rec_size, valid));
        if (8 * job.exp_hdr_words <= job.rec_size)
          check(done.engine < num_engines, $sformatf(
                "%s: header section written whole, so the picture is dispatched", job.name));
        for (int unsigned a = 0; a < job.rec_size; a++) begin
          bit was_written = mem.written.exists(job.rec_addr + a);
          if (a < valid && !was_written) missing++;
          if (a >= valid && was_written) past++;
        end
        check(missing == 0, $sformatf(
              "%s: %0d bytes of the %0d bytes of whole records not written", job.name, missing,
              valid));
        check(past == 0, $sformatf(
              "%s: %0d bytes written past the %0d bytes of whole records", job.name, past, valid));
      end
      compare_words(job, job.rec_addr, 0, valid / 8 < job.exp_words.size() ?
                    valid / 8 : job.exp_words.size(), "", mismatches);
      check(mismatches == 0, $sformatf(
            "%s: %0d of the %0d record words written before the overflow differ", job.name,
            mismatches, valid / 8));

      // Walk the CTU section when the header section is whole
      if (8 * job.exp_hdr_words <= job.rec_size) check_ctu_section(job, done, 0);
      compared_jobs++;
    endfunction

    // Walk the record buffer: every CTU's records at most once and in coding order
    function void check_ctu_section(nel_job job, nel_completion done, bit complete);
      longint unsigned addr = job.rec_addr;
      longint unsigned stop = job.rec_addr + done.rec_bytes;
      logic [63:0] word;
      int unsigned kind, length;
      int unsigned pic_w = 0, pic_h = 0, pic_size = 0;
      int unsigned col_bd[$], row_bd[$];
      int unsigned rs_to_ts[];
      bit seen[];
      int open_ctu = -1;
      longint last_ts = -1;
      int unsigned ctus = 0;
      bit ended = 0;
      bit ok = 1;
      string why = "";

      check(done.rec_bytes <= job.rec_size, $sformatf("%s: record bytes fit the buffer", job.name));
      if (done.rec_bytes > job.rec_size) return;

      // Read the picture and tiles records of the header section
      while (addr < stop) begin
        word   = mem.peek_word(addr);
        kind   = word[7:0];
        length = word[19:8];
        if (kind >= 8'h10) break;
        if (kind == 8'h01) begin
          logic [63:0] w2 = mem.peek_word(addr + 16);
          pic_w = w2[9:0];
          pic_h = w2[18:10];
          pic_size = w2[36:19];
        end else if (kind == 8'h03) begin
          int unsigned cols = word[24:20] + 2;
          int unsigned rows = word[29:25] + 2;
          for (int k = 0; k < cols + rows; k++) begin
            logic [63:0] w = mem.peek_word(addr + 8 + 8 * (k / 4));
            if (k < cols) col_bd.push_back(w[16*(k%4)+:16]);
            else row_bd.push_back(w[16*(k%4)+:16]);
          end
        end else if (kind != 8'h02 && kind != 8'h04) begin
          ok  = 0;
          why = $sformatf("unknown header record type %h", kind);
        end
        addr += 8 * (1 + length);
      end
      if (addr == stop && done.engine == 15) return;
      if (pic_size == 0 || pic_size != pic_w * pic_h || col_bd.size() < 2 || row_bd.size() < 2) begin
        check(!complete, $sformatf("%s: picture and tiles records readable", job.name));
        return;
      end

      // CtbAddrRsToTs of H.265 6.5.1
      rs_to_ts = new[pic_size];
      seen = new[pic_size];
      for (int rs = 0; rs < pic_size; rs++) begin
        int unsigned x = rs % pic_w, y = rs / pic_w, tx = 0, ty = 0, ts = 0;
        while (tx + 2 < col_bd.size() && x >= col_bd[tx+1]) tx++;
        while (ty + 2 < row_bd.size() && y >= row_bd[ty+1]) ty++;
        for (int i = 0; i < tx; i++) ts += (row_bd[ty+1] - row_bd[ty]) * (col_bd[i+1] - col_bd[i]);
        for (int j = 0; j < ty; j++) ts += pic_w * (row_bd[j+1] - row_bd[j]);
        ts += (y - row_bd[ty]) * (col_bd[tx+1] - col_bd[tx]) + x - col_bd[tx];
        rs_to_ts[rs] = ts;
      end

      // Walk the CTU section
      while (addr < stop && ok) begin
        int unsigned ctu;
        word = mem.peek_word(addr);
        kind = word[7:0];
        length = word[19:8];
        ctu = word[37:20];
        if (ended) begin
          ok  = 0;
          why = "a record follows the picture end record";
        end else if (length > 7) begin
          ok  = 0;
          why = $sformatf("CTU-section record of %0d words", length + 1);
        end else if (kind == 8'h10 || (kind == 8'h16 && open_ctu < 0)) begin
          // A bad CTU end without a CTU record stands for a CTU whose record was dropped
          if (open_ctu >= 0) begin
            ok  = 0;
            why = $sformatf("CTU %0d starts before CTU %0d ends", ctu, open_ctu);
          end else if (ctu >= pic_size) begin
            ok  = 0;
            why = $sformatf("CTU address %0d past the picture", ctu);
          end else if (seen[ctu]) begin
            ok  = 0;
            why = $sformatf("CTU %0d appears twice", ctu);
          end else if (longint'(rs_to_ts[ctu]) <= last_ts) begin
            ok  = 0;
            why = $sformatf("CTU %0d out of coding order", ctu);
          end else if (kind == 8'h16 && word[45:38] == 0) begin
            ok  = 0;
            why = $sformatf("good CTU end of %0d without a CTU record", ctu);
          end
          if (ok) begin
            seen[ctu] = 1;
            ctus++;
            last_ts  = rs_to_ts[ctu];
            open_ctu = kind == 8'h10 ? int'(ctu) : -1;
          end
        end else if (kind >= 8'h11 && kind <= 8'h15) begin
          if (open_ctu < 0) begin
            ok  = 0;
            why = $sformatf("record type %h outside a CTU", kind);
          end
        end else if (kind == 8'h16) begin
          if (ctu != open_ctu) begin
            ok  = 0;
            why = $sformatf("CTU end of %0d closes CTU %0d", ctu, open_ctu);
          end
          if (complete && word[45:38] != 0) begin
            ok  = 0;
            why = $sformatf("CTU %0d ends with status %h in a good picture", ctu, word[45:38]);
          end
          open_ctu = -1;
        end else if (kind == 8'h17) begin
          if (open_ctu >= 0) begin
            ok  = 0;
            why = $sformatf("slice end inside CTU %0d", open_ctu);
          end
        end else if (kind == 8'h18) begin
          ended = 1;
        end else begin
          ok  = 0;
          why = $sformatf("unknown CTU-section record type %h", kind);
        end
        addr += 8 * (1 + length);
      end
      check(ok, $sformatf("%s: CTU section well formed: %s", job.name, why));
      check(addr == stop || !ok, $sformatf(
            "%s: records end at the completion's byte count", job.name));
      if (complete) begin
        check(ctus == pic_size, $sformatf(
              "%s: %0d of %0d CTUs have records", job.name, ctus, pic_size));
        check(ended, $sformatf("%s: picture end record written", job.name));
      end
    endfunction
  endclass

  // Pushes jobs and collects completions in submission order
  class nel_job_driver;
    nel_reg_driver   regs;
    nel_scoreboard   board;
    nel_mem          mem;
    int unsigned     poll_gap               = 16;
    bit              verbose                = 1;
    bit              sample_status;
    int unsigned     max_busy_engines;

    // Totals of the completions, for the measurements
    longint unsigned total_bins;
    longint unsigned total_cycles;
    longint unsigned total_rec_bytes;
    longint unsigned engine_bins      [16];
    longint unsigned engine_cycles    [16];

    function new(nel_reg_driver regs, nel_scoreboard board, nel_mem mem);
      this.regs  = regs;
      this.board = board;
      this.mem   = mem;
    endfunction

    task push_all(nel_job jobs[$]);
      logic [31:0] value;
      foreach (jobs[i]) begin
        // Wait for room, because a push into a full command queue is dropped
        forever begin
          regs.read(REG_STATUS, value);
          if (value[5:0] < 6'd32) break;
          repeat (poll_gap) @(posedge mem.vif.clk);
        end
        jobs[i].push_cycle = mem.cycle;
        regs.push_job(jobs[i]);
        last_progress = mem.cycle;
      end
      regs.read(REG_ERR_STICKY, value);
      check(value[0] == 1'b0, "no job dropped by a full command queue");
    endtask

    // Wait for the head completion, read it and pop it
    task pop(output nel_completion done);
      logic [31:0] value;
      done = new();
      forever begin
        regs.read(REG_CPL_INFO, value);
        if (value[31]) break;
        if (sample_status) begin
          regs.read(REG_STATUS, value);
          if ($countones(value[27:24]) > max_busy_engines)
            max_busy_engines = $countones(value[27:24]);
        end
        repeat (poll_gap) @(posedge mem.vif.clk);
      end
      last_progress = mem.cycle;
      done.tag = value[15:0];
      done.error = value[23:16];
      done.engine = value[27:24];
      regs.read(REG_CPL_ERR_CTU, value);
      done.err_ctu = value;
      regs.read(REG_CPL_BYTES, value);
      done.bytes = value;
      regs.read(REG_CPL_BINS, value);
      done.bin_count = value;
      regs.read(REG_CPL_CYCLES, value);
      done.cycles = value;
      regs.read(REG_CPL_REC_BYTES, value);
      done.rec_bytes = value;
      regs.write(REG_CPL_POP, 32'h1);
    endtask

    task collect(nel_job jobs[$]);
      nel_completion done;
      foreach (jobs[i]) begin
        pop(done);
        jobs[i].done_cycle = mem.cycle;
        jobs[i].got_engine = done.engine;
        jobs[i].got_cycles = done.cycles;
        jobs[i].got_bytes = done.bytes;
        board.compare(jobs[i], done);
        if (!jobs[i].read_error && done.error == 0) begin
          total_bins += done.bin_count;
          total_cycles += done.cycles;
          total_rec_bytes += done.rec_bytes;
          if (done.engine < 16) begin
            engine_bins[done.engine] += done.bin_count;
            engine_cycles[done.engine] += done.cycles;
          end
        end
        if (verbose)
          $display(
              "job %0d %s: engine %0d error %h ctu %h bins %0d cycles %0d record bytes %0d",
              i,
              jobs[i].name,
              done.engine,
              done.error,
              done.err_ctu,
              done.bin_count,
              done.cycles,
              done.rec_bytes
          );
      end
    endtask

    // Push in one thread while the completions are collected in another
    task run(nel_job jobs[$]);
      bit pushed = 0;
      fork
        begin
          push_all(jobs);
          pushed = 1;
        end
      join_none
      collect(jobs);
      wait (pushed);
    endtask
  endclass

endpackage
