package wk_scrub_mon_pkg;
  import wk_tb_pkg::*;

  // scrub visits of every secded ram, seen at its scrub port
  string scrub_mem_path[$];
  int scrub_mem_words[$];
  int scrub_mem_base[$];
  int scrub_pointer[$];
  longint unsigned scrub_acks[$];
  int scrub_sbes[$];
  int scrub_dbes[$];
  longint unsigned scrub_gap_max[$];
  longint unsigned scrub_word_last[$];

  // functional accesses, and scrub corrections of a word read within a few cycles of them
  int write_last_addr[$];
  longint unsigned writes_seen[$];
  longint unsigned read_word_last[$];
  longint unsigned write_word_last[$];
  longint unsigned fix_word_last[$];
  int fixes_near_read[$];
  localparam int NEAR_CYCLES = 8;
  longint unsigned scrub_window_begin;

  // every functional write of one chosen ram, in order
  int write_log_mem = -1;
  int write_log_word[$];
  longint unsigned write_log_cycle[$];

  // the monitor sits inside the ram it watches, so the ram's path is the monitor's parent
  function automatic int add_scrub_mem(string monitor_path, int words);
    string path = monitor_path;
    for (int c = monitor_path.len() - 1; c > 0; c--)
    if (monitor_path[c] == ".") begin
      path = monitor_path.substr(0, c - 1);
      break;
    end
    scrub_mem_path.push_back(path);
    scrub_mem_words.push_back(words);
    scrub_mem_base.push_back(scrub_word_last.size());
    scrub_pointer.push_back(0);
    scrub_acks.push_back(0);
    scrub_sbes.push_back(0);
    scrub_dbes.push_back(0);
    scrub_gap_max.push_back(0);
    write_last_addr.push_back(-1);
    writes_seen.push_back(0);
    fixes_near_read.push_back(0);
    for (int w = 0; w < words; w++) begin
      scrub_word_last.push_back(cycle);
      read_word_last.push_back(0);
      write_word_last.push_back(0);
      fix_word_last.push_back(0);
    end
    return scrub_mem_path.size() - 1;
  endfunction

  function automatic void scrub_visit(int mem, int word, bit sbe, bit dbe);
    int index = scrub_mem_base[mem] + word;
    longint unsigned gap = cycle - scrub_word_last[index];
    if (gap > scrub_gap_max[mem]) scrub_gap_max[mem] = gap;
    scrub_word_last[index] = cycle;
    scrub_pointer[mem] = (word + 1) % scrub_mem_words[mem];
    scrub_acks[mem]++;
    if (sbe) scrub_sbes[mem]++;
    if (dbe) scrub_dbes[mem]++;
    if (sbe) begin
      fix_word_last[index] = cycle;
      if (read_word_last[index] != 0 && cycle - read_word_last[index] <= NEAR_CYCLES)
        fixes_near_read[mem]++;
    end
  endfunction

  function automatic void functional_access(int mem, int word, bit write);
    int index = scrub_mem_base[mem] + word;
    if (write) begin
      if (mem == write_log_mem) begin
        write_log_word.push_back(word);
        write_log_cycle.push_back(cycle);
      end
      write_word_last[index] = cycle;
      write_last_addr[mem] = word;
      writes_seen[mem]++;
    end else begin
      read_word_last[index] = cycle;
      if (fix_word_last[index] != 0 && cycle - fix_word_last[index] <= NEAR_CYCLES)
        fixes_near_read[mem]++;
    end
  endfunction

  // a reset puts the pointer back to word 0
  function automatic void scrub_reset(int mem);
    scrub_pointer[mem] = 0;
  endfunction

  // intervals are measured from here, as if every word had been scrubbed now
  function automatic void scrub_window_start();
    scrub_window_begin = cycle;
    foreach (scrub_word_last[i]) scrub_word_last[i] = cycle;
    foreach (scrub_gap_max[m]) scrub_gap_max[m] = 0;
  endfunction

  // the longest time a word of the memory went unscrubbed in the window, counting the words
  // still waiting for their next visit
  function automatic longint unsigned scrub_worst(int mem);
    longint unsigned worst = scrub_gap_max[mem];
    for (int w = 0; w < scrub_mem_words[mem]; w++) begin
      longint unsigned open = cycle - scrub_word_last[scrub_mem_base[mem]+w];
      if (open > worst) worst = open;
    end
    return worst;
  endfunction

  // the secded ram that holds an upset site's array
  function automatic int scrub_mem_of(string site_path);
    int found = -1;
    foreach (scrub_mem_path[m]) begin
      string path = scrub_mem_path[m];
      if (site_path.len() > path.len() && site_path.substr(0, path.len() - 1) == path &&
          site_path[path.len()] == "." && (found < 0 || path.len() > scrub_mem_path[found].len()))
        found = m;
    end
    return found;
  endfunction

  // stored bits read through the upset sites
  int peek_target;
  int peek_word;
  int peek_bit;
  logic peek_value;
  int peek_hits;
  event peek_kick;

  task automatic peek_site(int site, int word, int bit_index, output logic value);
    peek_target = site;
    peek_word = word;
    peek_bit = bit_index;
    peek_hits = 0;
    ->peek_kick;
    wait (peek_hits != 0);
    value = peek_value;
  endtask

endpackage
