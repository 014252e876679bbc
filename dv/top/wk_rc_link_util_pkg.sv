package wk_rc_link_util_pkg;
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_lp_pkg::*;
  import wk_ref_model_pkg::*;
  import wk_rc_util_pkg::*;
  import wk_rc_test_pkg::*;

  // link utilization runs that the test class does not hold, and every other test through it
  class wk_rc_link_util extends wk_rc_test;
    // Ports 0 to 2 read one dword at a time from port 3, and ports 4 to 6 from port 7, each
    // alternating RO so that every read takes a cell of its own. The links of ports 3 and 7
    // carry only these 12-byte reads and are measured as in the other runs.
    static task test_link_util_reads();
      localparam int CYCLES = 8000;
      localparam int WARMUP = 1000;
      int measured[] = '{3, 7};
      longint unsigned busy_bytes[NUM_ROOT_PORTS];
      longint unsigned held_cycles[NUM_ROOT_PORTS];
      longint unsigned last_bytes[NUM_ROOT_PORTS];
      int issued[NUM_ROOT_PORTS];
      int peak_out[NUM_ROOT_PORTS];
      bit feeding = 1'b1;

      util_setup();
      foreach (issued[p]) issued[p] = 0;
      foreach (peak_out[p]) peak_out[p] = 0;
      fork
        while (feeding) begin
          for (int p = 0; p < NUM_ROOT_PORTS; p++) begin
            int target = (p / 4) * 4 + 3;
            if (p == target) continue;
            while (ep[p].outstanding_count() < 192 && ep[p].issue_q.size() < 32) begin
              void'(ep[p].mem_read(bar0(target, 'h8000 + 'h1000 * (p % 4) + 4 * (issued[p] % 512)),
                                   4, issued[p] % 2 == 1));
              issued[p]++;
            end
          end
          repeat (8) @(tick);
        end
        begin
          repeat (WARMUP) @(tick);
          foreach (measured[i]) begin
            busy_bytes[measured[i]]  = 0;
            held_cycles[measured[i]] = 0;
            last_bytes[measured[i]]  = lp[measured[i]].tx_bytes;
          end
          repeat (CYCLES - WARMUP) begin
            @(tick);
            foreach (measured[i]) begin
              int p = measured[i];
              if (ref_model.forwarded[p].size() > peak_out[p])
                peak_out[p] = ref_model.forwarded[p].size();
              if (has_traffic(p) && has_credits(p)) begin
                held_cycles[p]++;
                busy_bytes[p] += lp[p].tx_bytes - last_bytes[p];
              end
              last_bytes[p] = lp[p].tx_bytes;
            end
          end
          feeding = 1'b0;
        end
      join

      foreach (measured[i]) begin
        int p = measured[i];
        real busy = held_cycles[p] == 0 ? 0.0 :
            real'(busy_bytes[p]) / (LINK_BYTES_PER_CYCLE * real'(held_cycles[p]));
        $display("LINK_UTIL 12-byte reads, alternating RO, from three ports port %0d: busy %0.1f%% of %0d cycles with credits and traffic (target 95%%)",
                 p, 100.0 * busy, held_cycles[p]);
        if (busy < 0.95)
          error($sformatf("link utilization of port %0d is %0.3f with 12-byte reads", p, busy));
        $display("port %0d: at most %0d peer reads out on the link without their final completion",
                 p, peak_out[p]);
      end
      wait_idle(400000);
    endtask

    static task run_test(string name);
      case (name)
        "link_util_reads": begin
          if (watchdog == 0) watchdog = 900_000;
          test_link_util_reads();
        end
        default: wk_rc_test::run_test(name);
      endcase
    endtask
  endclass

endpackage
