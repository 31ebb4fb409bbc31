// =============================================================================
// fzo_tb_test_ptr_es.svh : pointer interpreter, elastic store and latency tests
// =============================================================================

  // ===========================================================================
  // High-order pointer interpreter
  // ===========================================================================

  // Pointer moves on every STS-1: increments, decrements and NDF
  class test_hpi_moves extends fzo_tb_path_test;
    function new(fzo_tb_env env);
      super.new(env, "hpi_moves");
    endfunction

    function void provision();
      for (int unsigned s = 0; s < env.sts_num; s++) void'(env.src.add_path(s, 1, 20 + 3 * s));
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      foreach (src.path[h]) begin
        fzo_tb_path p = src.path[h];
        if (number < 5) continue;
        if ((number + h) % 6 == 0) p.just_next = (h % 2) ? JUST_INC : JUST_DEC;
        if (number == 20 + h % 8) p.ndf_next = 40 + h;
      end
    endfunction

    task per_frame(int unsigned number);
      hpi_slots = '{number % env.sts_num, (number + 7) % env.sts_num, (number + 21) % env.sts_num};
    endtask

    task run();
      start(0, ppm);
      hpi_slots = '{0, 1, 2};
      poll_frames(0, frames);
      if (env.hpi.slot[0].inc_count + env.hpi.slot[0].dec_count == 0)
        env.fail("no justification reached slot 0");
    endtask
  endclass

  // AIS, invalid pointers, LOP and recovery by three new pointers
  class test_hpi_states extends fzo_tb_path_test;
    function new(fzo_tb_env env);
      super.new(env, "hpi_states");
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_path p0 = src.path[0];
      fzo_tb_path p1 = src.path[1];
      fzo_tb_path p2 = src.path[2];
      // slot 0: two AIS frames, then five, then NDF recovery
      p0.ais = (number >= 6 && number < 8) || (number >= 12 && number < 17);
      if (number == 17) p0.ndf_next = 150;
      // slot 1: seven invalid pointers, then eight, then three new pointers
      if ((number >= 6 && number < 13) || (number >= 16 && number < 24))
        p1.word_override = 16'h0000;
      if (number == 28) p1.ptr = 60;
      // slot 2: NDF with an out-of-range offset, once and then eight times
      if (number == 6 || (number >= 10 && number < 18))
        p2.word_override = {NDF_ON, src.ss_bits(), 10'd800};
      if (number >= 22 && number < 25) p2.word_override = {NDF_OFF, src.ss_bits(), 10'd100};
    endfunction

    task run();
      start(0, ppm);
      hpi_slots = '{0, 1, 2, 3};
      poll_frames(0, frames);
    endtask
  endclass

  // Alternating AIS and normal pointers: LOP in SONET, NORM kept in SDH
  class test_hpi_alt extends fzo_tb_path_test;
    function new(fzo_tb_env env);
      super.new(env, "hpi_alt");
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      src.path[0].ais = (number >= 6 && number < 26 && number % 2 == 0);
      src.path[4].ais = (number >= 6 && number < 9);
      if (number == 26) src.path[0].ndf_next = 100;
    endfunction

    task run();
      start(0, ppm);
      hpi_slots = '{0, 4};
      poll_frames(0, frames);
      if (!sdh && env.hpi.slot[0].state == P_NORM && frames < 30)
        env.fail("plan did not reach LOP in SONET mode");
    endtask
  endclass

  // Two and three bit errors in an increment or decrement word
  class test_hpi_vote extends fzo_tb_path_test;
    bit vote8;
    function new(fzo_tb_env env);
      super.new(env, "hpi_vote");
      void'($value$plusargs("vote8=%d", vote8));
    endfunction

    task config_paths();
      env.hpi.vote8 = vote8;
      env.apb.write(U_HPI, HPI_CTRL, {31'b0, vote8});
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_path       p = src.path[0];
      bit         [9:0] v = 10'(p.ptr);
      case (number)
        // increment, two D bits hit
        8: begin
          p.just_next     = JUST_INC;
          p.word_override = {NDF_OFF, src.ss_bits(), v ^ I_MASK ^ 10'b01_0000_0100};
        end
        // decrement, one I and one D bit hit
        14: begin
          p.just_next     = JUST_DEC;
          p.word_override = {NDF_OFF, src.ss_bits(), v ^ D_MASK ^ 10'b10_0100_0000};
        end
        // increment with two I bits missing and one D bit hit: majority yes, 8 of 10 no
        20: begin
          p.just_next     = JUST_INC;
          p.word_override = {NDF_OFF, src.ss_bits(), v ^ I_MASK ^ 10'b10_1000_0001};
        end
        // decrement, two I bits hit
        30: begin
          p.just_next     = JUST_DEC;
          p.word_override = {NDF_OFF, src.ss_bits(), v ^ D_MASK ^ 10'b00_1000_1000};
        end
        default: ;
      endcase
    endfunction

    task run();
      start(0, ppm);
      hpi_slots = '{0};
      poll_frames(0, frames);
      if (env.hpi.slot[0].inc_count == 0 || env.hpi.slot[0].dec_count == 0)
        env.fail("model saw no justification from the voted words");
    endtask
  endclass

  // Concatenation indicator lost on one member of the largest group
  class test_hpi_conc extends fzo_tb_path_test;
    int unsigned victim;
    function new(fzo_tb_env env);
      super.new(env, "hpi_conc");
    endfunction

    function void provision();
      int unsigned size = env.sts_num == 48 ? 48 : 48;
      void'(env.src.add_path(0, size, 120));
      if (env.sts_num == 192) begin
        for (int unsigned s = 0; s < 192; s++)
        if (s % 4 != 0) void'(env.src.add_path(s, 1, 30 + s));
      end
      victim = env.src.path[0].slot[17];
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_path p = src.path[0];
      if (number == 10) begin
        p.member_word[victim]      = {NDF_OFF, src.ss_bits(), 10'd120};
        p.member_word_left[victim] = 12;
      end
      if (number == 30) begin
        p.member_word[victim]      = 16'hFFFF;
        p.member_word_left[victim] = 4;
      end
      if (number >= 8 && number % 5 == 0) p.just_next = JUST_INC;
    endfunction

    task run();
      start(0, ppm);
      hpi_slots = '{0, victim, env.src.path[0].slot[1]};
      poll_frames(0, frames);
    endtask
  endclass

  // ===========================================================================
  // Elastic store and drop bus
  // ===========================================================================

  // Mixed structure with moving pointers; the sink checks every payload byte
  class test_es_drop extends fzo_tb_path_test;
    int unsigned every;
    function new(fzo_tb_env env);
      super.new(env, "es_drop");
      every = 8;
      void'($value$plusargs("every=%d", every));
    endfunction

    function void provision();
      int unsigned g = env.sts_num / 3;
      void'(env.src.add_path(1, 3, 200));
      void'(env.src.add_path(2, 12, 300));
      for (int unsigned s = 0; s < env.sts_num; s++)
      if (s % g != 1 && (s % g) % (g / 4) != 2) void'(env.src.add_path(s, 1, 10 + 5 * s));
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      if (number < 6) return;
      foreach (src.path[h]) begin
        fzo_tb_path p = src.path[h];
        if ((number + h) % every == 0) begin
          if (p.ptr < 30) p.just_next = JUST_INC;
          else if (p.ptr > 750) p.just_next = JUST_DEC;
          else p.just_next = ((number / every + h) % 2) ? JUST_INC : JUST_DEC;
        end
      end
    endfunction

    task run();
      start(1, ppm);
      hpi_slots = '{1, 2, 0};
      poll_frames(0, frames);
      report();
    endtask

    function void report();
      int unsigned bytes = 0;
      int unsigned j1 = 0;
      int unsigned adj = 0;
      int unsigned lost = 0;
      int unsigned duplicated = 0;
      int unsigned mismatched = 0;
      foreach (env.sink.head[h]) begin
        lost += env.sink.head[h].lost;
        duplicated += env.sink.head[h].duplicated;
        mismatched += env.sink.head[h].mismatched;
        bytes += env.sink.head[h].bytes_checked;
        j1 += env.sink.head[h].j1_checked;
        adj += env.sink.head[h].inc_seen + env.sink.head[h].dec_seen;
        if (env.sink.head[h].bytes_checked == 0)
          env.fail($sformatf("no drop payload checked for head %0d", h));
        if (env.sink.head[h].late_ndf != 0)
          env.fail($sformatf(
                   "head %0d sent %0d NDF after the first %0d frames with no new pointer upstream",
                   h,
                   env.sink.head[h].late_ndf,
                   env.sink.settle_frames
                   ));
      end
      $display("FIGURE top_%s_bytes_checked %0d", name, bytes);
      $display("FIGURE top_%s_j1_checked %0d", name, j1);
      $display("FIGURE top_%s_drop_adjustments %0d", name, adj);
      $display("FIGURE top_%s_bytes_lost_or_duplicated %0d", name, lost + duplicated);
      $display("FIGURE top_%s_bytes_lost %0d", name, lost);
      $display("FIGURE top_%s_bytes_duplicated %0d", name, duplicated);
      $display("FIGURE top_%s_bytes_mismatched %0d", name, mismatched);
      if (lost + duplicated + mismatched != 0)
        env.fail($sformatf(
                 "%0d bytes lost, %0d duplicated and %0d other payload bytes wrong on the drop bus",
                 lost,
                 duplicated,
                 mismatched
                 ));
    endfunction
  endclass

  // Every pointer justifies once every four frames on the full line
  class test_fullline extends test_es_drop;
    function new(fzo_tb_env env);
      super.new(env);
      name  = "fullline";
      every = 4;
    endfunction

    function void provision();
      for (int unsigned s = 0; s < env.sts_num; s++) void'(env.src.add_path(s, 1, 100 + 2 * s));
    endfunction

    // Odd slots always increment and even slots always decrement, so every
    // generator has to follow at its own maximum rate.
    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      if (number < 6) return;
      foreach (src.path[h])
      if ((number + h) % 4 == 0) src.path[h].just_next = (h % 2) ? JUST_INC : JUST_DEC;
    endfunction

    // The sink counts every fault to the end instead of stopping at the first,
    // so the report gives the real number of bytes lost or duplicated.
    task run();
      start(1, 0);
      env.sink.tally = 1;
      hpi_slots      = '{0};
      chk_frm        = 1;
      poll_frames(0, frames);
      report();
    endtask
  endclass

  // ===========================================================================
  // Receive latency
  // ===========================================================================

  // The fill of slot 0 read at many instants fixes the cycle in which a byte
  // that entered the line is written into the elastic store. The latency
  // excluding the fill adds the store's own write, read and output cycles.
  class latency_fit;
    longint sample_t   [$];
    int     sample_fill[$];

    longint in_sorted [$];
    longint out_sorted[$];

    // Number of values not above a limit in an ascending list
    static function int unsigned count_upto(const ref longint list[$], input longint limit);
      int lo = 0;
      int hi = list.size();
      while (lo < hi) begin
        int mid = (lo + hi) / 2;
        if (list[mid] <= limit) lo = mid + 1;
        else hi = mid;
      end
      return lo;
    endfunction

    // Fill of slot 0 at 200 instants, with the probed bytes of head 0 timed
    task sample(fzo_tb_env env);
      for (int k = 0; k < 200; k++) begin
        bit     [31:0] value;
        longint        t0;
        env.wait_cycles($urandom_range(3, 97));
        t0 = env.vif.cycle;
        env.apb.read(U_ES, ES_SLOT + 0, value);
        sample_t.push_back((t0 + env.vif.cycle) / 2);
        sample_fill.push_back(int'(value[14:10]));
      end
    endtask

    // Delay that fits the samples best, once the sampled bytes have left
    task fit(fzo_tb_env env);
      longint min_total = -1;
      int     best_d = -1;
      int     best_cost = 1 << 30;
      int     cost                [400];
      int     best_list           [  $];
      foreach (env.sink.out_time[i]) begin
        if (env.src.in_time.exists(
                i
            ) && (min_total < 0 || env.sink.out_time[i] - env.src.in_time[i] < min_total))
          min_total = env.sink.out_time[i] - env.src.in_time[i];
      end
      if (min_total < 0) env.fail("no probed byte reached the drop bus");
      foreach (env.src.in_time[i]) in_sorted.push_back(env.src.in_time[i]);
      foreach (env.sink.out_time[i]) out_sorted.push_back(env.sink.out_time[i] - 2);
      in_sorted.sort();
      out_sorted.sort();
      // The cost of a candidate is the number of samples off the most common
      // constant. The true delay sits in the middle of the cheapest run,
      // because only samples close to a write disagree there.
      for (int d = 0; d < 400; d++) begin
        int c              [$];
        int mode_value = 0;
        int mode_count = 0;
        int run = 0;
        foreach (sample_t[j])
        c.push_back(sample_fill[j] - int'(count_upto(in_sorted, sample_t[j] - d - 1
                    )) + int'(count_upto(out_sorted, sample_t[j])));
        c.sort();
        foreach (c[j]) begin
          run = (j > 0 && c[j] == c[j-1]) ? run + 1 : 1;
          if (run > mode_count) begin
            mode_count = run;
            mode_value = c[j];
          end
        end
        cost[d] = c.size() - mode_count;
      end
      foreach (cost[d]) if (cost[d] < best_cost) best_cost = cost[d];
      foreach (cost[d]) if (cost[d] == best_cost) best_list.push_back(d);
      best_d = best_list[best_list.size()/2];
      $display("FIGURE top_rx_latency_total_min_cycles %0d", min_total);
      $display("FIGURE top_rx_latency_fit_outliers %0d of %0d", best_cost, sample_t.size());
      $display("FIGURE top_rx_latency_fit_range %0d to %0d", best_list[0] + 4, best_list[$] + 4);
      $display("FIGURE top_rx_latency_cycles %0d", best_d + 4);
      if (best_list[$] - best_list[0] > 16 || best_cost > sample_t.size() / 10)
        env.fail($sformatf(
                 "fill samples fit no single latency (delays %0d to %0d, %0d outliers)",
                 best_list[0],
                 best_list[$],
                 best_cost
                 ));
      if (best_d + 4 > 96) env.fail($sformatf("receive latency %0d cycles exceeds 96", best_d + 4));

      // The fit is counted on the clock, so it is given one more cycle
      if (best_list[$] - best_list[0] <= 16 && best_cost <= sample_t.size() / 10) begin
        fzo_tb_cov_pkg::latency_fits++;
        env.wait_cycles(1);
      end
    endtask
  endclass

  class test_latency extends fzo_tb_path_test;
    function new(fzo_tb_env env);
      super.new(env, "latency");
    endfunction

    task run();
      latency_fit latency = new();
      env.make_line(sdh, offset, 0);
      env.src.probe_head = 0;
      provision();
      env.provision_models(1);
      bring_up_keep();
      poll_frames(0, 6);
      latency.sample(env);
      poll_frames(env.src.frame_count, env.src.frame_count + 1);
      latency.fit(env);
    endtask
  endclass
