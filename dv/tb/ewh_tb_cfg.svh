class ewh_tb_cfg;
  // fabric timing of the home node
  int unsigned latency_min                     = 1;
  int unsigned latency_max                     = 12;
  int unsigned ready_percent                   = 70;
  int unsigned retry_delay_max                 = 16;
  bit          fabric_random                   = 1;
  bit          broadcast_snoops                = 0;
  int unsigned wb_ack_delay                    = 0;
  int unsigned fill_delay                      = 0;

  // core timing
  int unsigned load_idle_percent               = 20;
  int unsigned store_idle_percent              = 20;
  int unsigned loads_in_flight                 = 24;
  int unsigned max_retries                     = 4;

  // run-time modes as written to the registers
  bit          older_wins                      = 0;
  bit          way_masks                       = 0;
  bit          spill                           = 0;
  int unsigned budget                          = 256;
  bit          predictor                       = 0;
  int unsigned backoff_limit                   = 4;
  int unsigned fallback_run                    = 16;
  int unsigned hold_cap                        = 512;

  // abandon flag of an ACK whose program falls back: 0 never, 1 always, 2 at random
  int unsigned abandon_mode                    = 2;

  // memory map
  paddr_t      device_base                     = 40'h80_0000_0000;
  paddr_t      device_limit                    = 40'h80_0001_0000;

  // address pools for generated programs
  line_addr_t  hot_lines         [     $];
  line_addr_t  shared_lines      [     $];
  line_addr_t  private_lines     [Agents] [$];
  line_addr_t  device_lines      [     $];

  int unsigned hang_cycles                     = 20000;
  int unsigned error_limit                     = 6;

  // register values after reset
  function void reset_predictor();
    predictor = 0;
    backoff_limit = 4;
    fallback_run = 16;
    hold_cap = 512;
  endfunction

  function bit is_device(paddr_t addr);
    return addr >= device_base && addr < device_limit;
  endfunction

  // lines spread over sets, so that a pool stays clear of capacity limits
  function void make_pools(int hot, int shared, int per_agent);
    line_addr_t base;
    hot_lines.delete();
    shared_lines.delete();
    base = line_addr_t'(40'h00_0100_0000 >> 6);
    for (int i = 0; i < hot; i++) hot_lines.push_back(base + line_addr_t'(i * 5));
    base = line_addr_t'(40'h00_0200_0000 >> 6);
    for (int i = 0; i < shared; i++) shared_lines.push_back(base + line_addr_t'(i * 3));
    for (int agent = 0; agent < Agents; agent++) begin
      private_lines[agent].delete();
      base = line_addr_t'((40'h00_1000_0000 + 40'(agent) * 40'h10_0000) >> 6);
      for (int i = 0; i < per_agent; i++)
      private_lines[agent].push_back(base + line_addr_t'(i * 7));
    end
    device_lines.delete();
    for (int i = 0; i < 8; i++) device_lines.push_back(line_of(device_base) + line_addr_t'(i));
  endfunction
endclass
