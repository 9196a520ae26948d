// =============================================================================
// nwl_tb_label_pkg.sv : Label stack tests of the standard program
// =============================================================================

package nwl_tb_label_pkg;
  import nwl_pkg::*;
  import nwl_tb_pkg::*;
  import nwl_tb_regs_pkg::*;
  import nwl_tb_test_pkg::*;
  import nwl_tb_spec_pkg::*;

  // Label stack rule of the MPLS word
  localparam int LABEL_BYTES = 4;
  localparam int LABEL_RUN = 15;
  localparam int LABEL_S_BYTE = 2;
  localparam int LABEL_LOOK_BYTES = 5;
  localparam int TYPE_MPLS = 8'h12;
  localparam int ETH_BYTES = 14;
  localparam int TAG_BYTES = 4;

  localparam int LINE_PACKETS = 20_000;

  class nwl_label_test extends nwl_spec_test;
    longint steps_checked;
    longint steps_complete;
    longint steps_cut;

    function new(virtual nwl_tb_if vif);
      super.new(vif);
    endfunction

    virtual task run_extra(output bit found);
      found = 1;
      case (name)
        "scapy_mpls": test_scapy();
        "linerate64_mpls": test_line_pcap(64);
        "linerate65_mpls": test_line_pcap(65);
        "cases_lstack": test_label_cases(1);
        "cases_lstride": test_label_cases(0);
        "commit_rule_stride", "commit_rule_bit512", "commit_rule_ctz": test_rule();
        default: super.run_extra(found);
      endcase
    endtask

    // =========================================================================
    // Scapy frames of one size at line rate
    // =========================================================================
    task automatic test_line_pcap(int size);
      string       pcap_path;
      string       offsets_path;
      int          count;
      int          total = LINE_PACKETS;
      int unsigned base;
      env.cycle_limit = 400_000;
      void'($value$plusargs("PACKETS=%d", total));
      if (!$value$plusargs("PCAP=%s", pcap_path) || !$value$plusargs("OFFSETS=%s", offsets_path))
      begin
        nwl_log::error("no Scapy files given (+PCAP, +OFFSETS)");
        return;
      end
      if (nwl_pcap_load(pcap_path, offsets_path) != 0) begin
        nwl_log::error($sformatf("Scapy files %s could not be read", pcap_path));
        return;
      end
      count = nwl_pcap_count();
      if (count <= 0) begin
        nwl_log::error($sformatf("Scapy set %s holds no packets", pcap_path));
        return;
      end
      for (int i = 0; i < count; i++)
        if (nwl_pcap_len(i) != size)
          nwl_log::error($sformatf("Scapy frame %0d has %0d bytes, expected %0d", i,
                                   nwl_pcap_len(i), size));
      $display("scapy %s: %0d frames, %0d sent", pcap_path, count, total);

      start_program();
      sb.latency_check = 1;
      sb.fixed_check = 1;
      sb.depth_by_model = 1;
      profile(size, size);
      wait_sent();
      env.wait_cycles(16);

      // The set is sent in turn, so frame i % count is result base + i
      base = rx.next_seq;
      for (int i = 0; i < total; i++) begin
        sb.scapy_of_seq[base+i] = i % count;
        send(seg.gen.make_pcap(i % count));
      end
      wait_sent();
      line_rate_check(156.25 / real'(size + FRAME_OVERHEAD));
      drain();
      expect_equal("header maps checked against Scapy", sb.scapy_checked, total);
      expect_equal("results lost", sb.lost, 0);
      $display("METRIC test=%s packets=%0d lost=%0d scapy_maps=%0d latency=%0d-%0d", name, total,
               sb.lost, sb.scapy_checked, sb.latency_min, sb.latency_max);
      sb.depth_latency_report(name, 1);
      end_checks();
    endtask

    // =========================================================================
    // Directed cases, with the MPLS steps of each stack checked
    // =========================================================================
    task automatic test_label_cases(bit check_steps);
      nwl_packet   packets[int unsigned];
      int          count;
      int unsigned base;
      env.cycle_limit = 400_000;
      if (case_list == "") begin
        nwl_log::error("no case file given (+CASES)");
        return;
      end
      if (nwl_case_load(case_list) != 0) begin
        nwl_log::error($sformatf("case file %s could not be read", case_list));
        return;
      end
      count = nwl_case_count();
      if (count <= 0) nwl_log::error($sformatf("case file %s holds no packets", case_list));
      $display("cases %s: %0d packets", case_list, count);
      start_program();
      sb.latency_check = 1;
      sb.keep_results = 1;
      profile(64, 64);
      seg.line_rate = 0;
      seg.align = 0;
      wait_sent();
      env.wait_cycles(16);

      base = rx.next_seq;
      for (int i = 0; i < count; i++) begin
        packets[base+i] = seg.gen.make_case(i);
        send(packets[base+i]);
      end
      wait_sent();
      drain();

      if (check_steps) begin
        foreach (sb.kept[i])
          if (packets.exists(sb.kept[i].seq)) check_label_steps(packets[sb.kept[i].seq], sb.kept[i]);
        $display("METRIC test=%s label_steps_checked=%0d complete=%0d cut=%0d", name,
                 steps_checked, steps_complete, steps_cut);
        if (steps_checked == 0) nwl_log::error("no label stack had its steps checked");
      end
      end_checks();
    endtask

    // A stack of D labels takes 1 + ceil((D - 1) / 15) MPLS steps, each with
    // one map entry at its first label: the runs of 15 labels above the
    // bottom label, then the bottom label alone. A step whose first label or
    // the byte after it is not received raises WINDOW or TRUNCATED, as does a
    // short packet that ends inside a run. A stop bit that is not received
    // reads as zero, which makes the run 15 labels long.
    function void check_label_steps(nwl_packet pkt, nwl_result_t res);
      int         start = ETH_BYTES;
      int         first = 1;
      int         depth = 0;
      int         steps;
      int         win_len = (pkt.len < WIN_BYTES) ? pkt.len : WIN_BYTES;
      bit         long_pkt = pkt.len > WIN_BYTES;
      int         offset;
      int         reached;
      int         entries = 0;
      int         seen = 0;
      int         offsets[$];
      bit  [15:0] ethertype;
      bit         bottom = 0;

      // Stack start after the tags, and its depth to the first bottom label
      if (pkt.len < ETH_BYTES) return;
      ethertype = {pkt.bytes[12], pkt.bytes[13]};
      while ((ethertype == 16'h8100 || ethertype == 16'h88A8) && start + TAG_BYTES <= pkt.len) begin
        ethertype = {pkt.bytes[start+2], pkt.bytes[start+3]};
        start += TAG_BYTES;
        first++;
      end
      if (ethertype != 16'h8847 && ethertype != 16'h8848) return;
      for (int p = start; p + LABEL_S_BYTE < pkt.len && !bottom; p += LABEL_BYTES) begin
        depth++;
        bottom = pkt.bytes[p+LABEL_S_BYTE][0];
      end
      if (!bottom) return;
      steps = 1 + (depth - 1 + LABEL_RUN - 1) / LABEL_RUN;
      if (first + steps >= STEP_COUNT) return;

      // Steps the packet lets the word complete
      offset = start;
      reached = steps;
      for (int k = 0; k < steps; k++) begin
        int run;
        if (offset > WIN_BYTES - 1 || offset + LABEL_LOOK_BYTES > win_len) begin
          reached = k;
          break;
        end
        offsets.push_back(offset);
        if (k == steps - 1) break;
        run = depth - 1 - LABEL_RUN * k;
        if (run > LABEL_RUN) run = LABEL_RUN;
        if (run < LABEL_RUN && offset + LABEL_BYTES * run + LABEL_S_BYTE >= win_len) run = LABEL_RUN;
        if (!long_pkt && offset + LABEL_BYTES * run > win_len) begin
          offsets.pop_back();
          reached = k;
          break;
        end
        offset += LABEL_BYTES * run;
      end

      // Map entries of the stack, and the exception of a cut stack
      for (int i = 0; i < int'(res.map_count) && i < MAP_COUNT; i++) begin
        if (int'(res.map[i].hdr_type) != TYPE_MPLS) continue;
        if (entries < offsets.size() && int'(res.map[i].offset) == (offsets[entries] & 8'hFF))
          seen++;
        entries++;
      end
      steps_checked++;
      if (reached == steps) steps_complete++;
      else steps_cut++;
      if (entries != reached || seen != reached)
        nwl_log::error($sformatf(
                       "seq %0d: %0d labels at %0d, %0d MPLS map entries (%0d at the expected offsets), expected %0d of %0d steps",
                       res.seq, depth, start, entries, seen, reached, steps));
      if (reached < steps) begin
        if (res.exc.kind != (long_pkt ? EXC_WINDOW : EXC_TRUNCATED) ||
            int'(res.exc.step) != first + reached)
          nwl_log::error($sformatf(
                         "seq %0d: %0d labels, exception %0d at step %0d, expected %0s at step %0d",
                         res.seq, depth, res.exc.kind, res.exc.step,
                         long_pkt ? "WINDOW" : "TRUNCATED", first + reached));
      end else if (res.exc.kind != EXC_NONE && int'(res.exc.step) < first + steps) begin
        nwl_log::error($sformatf("seq %0d: %0d labels, exception %0d at step %0d inside the stack",
                                 res.seq, depth, res.exc.kind, res.exc.step));
      end
    endfunction
  endclass

endpackage
