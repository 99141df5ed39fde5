// reset values, access types and every PSLVERR case of the register block
class test_apb_registers extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  task check_counters(int core);
    ewh_core_driver driver = env.cores[core];
    ewh_apb_driver  apb = env.apb[core];
    for (int t = 0; t < 2; t++) begin
      logic [11:0] base = 12'h040 + 12'(32 * t);
      apb.read_expect(base, driver.thread_commits[t]);
      for (int cause = 1; cause <= 7; cause++)
      apb.read_expect(base + 12'(4 * cause), driver.thread_aborts[t][cause]);
    end
    apb.read_expect(12'h018, {16'(driver.threads[1].consecutive), 16'(driver.threads[0].consecutive)
                    });
  endtask

  virtual task body();
    ewh_apb_driver apb = env.apb[0];
    logic [11:0] gaps[$] = '{
        12'h034,
        12'h038,
        12'h03C,
        12'h0E0,
        12'h0AC,
        12'h0FC,
        12'h100,
        12'h800,
        12'hFFC,
        12'h001,
        12'h002,
        12'h003,
        12'h009,
        12'h042,
        12'h05D
    };
    logic [11:0] read_only[$] = '{
        12'h000,
        12'h004,
        12'h014,
        12'h018,
        12'h024,
        12'h028,
        12'h02C,
        12'h030,
        12'h040,
        12'h044,
        12'h048,
        12'h04C,
        12'h050,
        12'h054,
        12'h058,
        12'h060,
        12'h064,
        12'h068,
        12'h06C,
        12'h070,
        12'h074,
        12'h078,
        12'h05C,
        12'h07C,
        12'h094,
        12'h098,
        12'h09C,
        12'h0A0
    };

    // reset values on every core
    for (int c = 0; c < Cores; c++) begin
      env.apb[c].read_expect(12'h000, 32'h4557_4801);
      env.apb[c].read_expect(12'h004, 32'h0000_0102);
      env.apb[c].read_expect(12'h008, 32'h0);
      env.apb[c].read_expect(12'h00C, 32'd256);
      env.apb[c].read_expect(12'h010, 32'h0000_FFFF);
      env.apb[c].read_expect(12'h014, 32'h0);
      env.apb[c].read_expect(12'h018, 32'h0);
      env.apb[c].read_expect(12'h01C, 32'h0000_1004);
      env.apb[c].read_expect(12'h020, 32'h0000_0200);
      for (int t = 0; t < 2; t++) begin
        env.apb[c].read_expect(12'h024 + 12'(8 * t), 32'h0);
        env.apb[c].read_expect(12'h028 + 12'(8 * t), 32'h0);
      end
      for (int t = 0; t < 2; t++)
      for (int r = 0; r < 8; r++) env.apb[c].read_expect(12'h040 + 12'(32 * t + 4 * r), 32'h0);
      for (logic [11:0] offset = 12'h080; offset <= 12'h0A4; offset += 4)
      env.apb[c].read_expect(offset, 32'h0);
    end

    // error registers: enables read back, status and log bits written with 1 on a clear state
    apb.write_expect(12'h084, 32'hFFFF_FFFF, 0);
    apb.read_expect(12'h084, 32'h0000_001F);
    apb.write_expect(12'h084, 32'h0, 0);
    apb.write_expect(12'h080, 32'hFFFF_FFFF, 0);
    apb.read_expect(12'h080, 32'h0);
    apb.write_expect(12'h088, 32'hFFFF_FFFF, 0);
    apb.read_expect(12'h088, 32'h0);

    // read-only registers refuse writes and keep their value
    foreach (read_only[i]) begin
      logic [31:0] previous;
      bit error;
      apb.read(read_only[i], previous, error);
      apb.write_expect(read_only[i], 32'hFFFF_FFFF, 1);
      apb.read_expect(read_only[i], previous);
    end

    // unmapped offsets
    foreach (gaps[i]) begin
      apb.read_expect(gaps[i], 32'h0, 1);
      apb.write_expect(gaps[i], 32'h1234_5678, 1);
    end

    // fields, ranges and ignored bits
    apb.write_expect(12'h008, 32'hFFFF_FFF0, 0);
    apb.read_expect(12'h008, 32'h0);
    apb.write_expect(12'h008, 32'hFFFF_FFF8, 0);
    apb.read_expect(12'h008, 32'h8);
    apb.write_expect(12'h008, 32'h0000_0007, 0);
    apb.read_expect(12'h008, 32'h7);
    apb.write_expect(12'h008, 32'h0000_0000, 0);
    apb.write_expect(12'h01C, 32'h0000_1007, 1);
    apb.write_expect(12'h01C, 32'h0000_1000, 1);
    apb.write_expect(12'h01C, 32'h0000_0005, 1);
    apb.read_expect(12'h01C, 32'h0000_1004);
    apb.write_expect(12'h01C, 32'h0000_0101, 0);
    apb.read_expect(12'h01C, 32'h0000_0101);
    apb.write_expect(12'h01C, 32'hFFFF_FFFE, 0);
    apb.read_expect(12'h01C, 32'h0000_FF06);
    apb.write_expect(12'h01C, 32'h0000_1004, 0);
    apb.write_expect(12'h020, 32'hFFFF_0000, 0);
    apb.read_expect(12'h020, 32'h0);
    apb.write_expect(12'h020, 32'h1234_FFFF, 0);
    apb.read_expect(12'h020, 32'h0000_FFFF);
    apb.write_expect(12'h020, 32'h0000_0200, 0);
    apb.write_expect(12'h00C, 32'd16, 0);
    apb.read_expect(12'h00C, 32'd16);
    apb.write_expect(12'h00C, 32'd1024, 0);
    apb.read_expect(12'h00C, 32'd1024);
    apb.write_expect(12'h00C, 32'd15, 1);
    apb.write_expect(12'h00C, 32'd1025, 1);
    apb.write_expect(12'h00C, 32'd0, 1);
    apb.write_expect(12'h00C, 32'h0000_07FF, 1);
    apb.read_expect(12'h00C, 32'd1024);
    apb.write_expect(12'h00C, 32'hFFFF_F900, 0);
    apb.read_expect(12'h00C, 32'h0000_0100);
    apb.write_expect(12'h010, 32'h0000_FF00, 1);
    apb.write_expect(12'h010, 32'h0000_00FF, 1);
    apb.write_expect(12'h010, 32'h0000_0000, 1);
    apb.read_expect(12'h010, 32'h0000_FFFF);
    apb.write_expect(12'h010, 32'hABCD_0F30, 0);
    apb.read_expect(12'h010, 32'h0000_0F30);
    apb.write_expect(12'h010, 32'h0000_FFFF, 0);

    // mode writes while a thread is active, and the status of each state
    begin
      ewh_script first = script(0);
      ewh_script second = script(1);
      first.tx_begin();
      first.tx_begin();
      first.delay(400);
      first.tx_commit(0);
      first.tx_commit();
      second.delay(150);
      second.tx_begin();
      second.tx_abort(8'h5A);
      second.delay(300);
      second.command(OpAck);
      env.cores[0].threads[1].auto_ack = 0;
      submit(first);
      submit(second);
      env.wait_cycles(100);
      apb.read_expect(12'h014, 32'h0000_000A);
      apb.write_expect(12'h008, 32'h1, 1);
      apb.write_expect(12'h00C, 32'd512, 1);
      apb.write_expect(12'h010, 32'h0000_0F0F, 1);
      apb.write_expect(12'h01C, 32'h0000_0803, 1);
      apb.write_expect(12'h020, 32'h0000_0100, 1);
      apb.read_expect(12'h01C, 32'h0000_1004);
      apb.read_expect(12'h020, 32'h0000_0200);
      apb.read_expect(12'h008, 32'h0);
      apb.read_expect(12'h00C, 32'h100);
      env.wait_cycles(150);
      apb.read_expect(12'h014, {11'b0, 1'b1, 4'b0, 16'h000A});
      check_counters(0);
      run_programs(5000);
      env.cores[0].threads[1].auto_ack = 1;
      env.wait_cycles(10);
      apb.read_expect(12'h014, 32'h0);
      check_counters(0);
    end

    // mode writes racing outer BEGINs on one core
    begin
      ewh_script racer[2];
      int unsigned refused = 0, taken = 0;
      longint write_cycles[$];
      bit write_refused[$];
      for (int t = 0; t < 2; t++) begin
        racer[t] = script(t);
        for (int i = 0; i < 40; i++) begin
          racer[t].delay($urandom_range(12));
          racer[t].tx_begin();
          racer[t].delay($urandom_range(6));
          racer[t].tx_commit();
        end
        submit(racer[t]);
      end
      while (!env.cores[0].finished() && !env.stopped) begin
        bit error;
        apb.write(12'h008, 32'h0, error);
        write_cycles.push_back(apb.last_access);
        write_refused.push_back(error);
      end
      run_programs(5000);
      foreach (write_cycles[w]) begin
        longint cycle = write_cycles[w];
        bit inside_tx = 0;
        bit same_cycle = 0;
        ewh_core_driver driver = env.cores[0];
        for (int t = 0; t < 2; t++) begin
          foreach (driver.begin_cycles[t][i]) begin
            if (cycle > driver.begin_cycles[t][i] && cycle <= driver.end_cycles[t][i])
              inside_tx = 1;
            if (cycle == driver.begin_cycles[t][i]) same_cycle = 1;
          end
        end
        if (write_refused[w]) refused++;
        else taken++;
        if (same_cycle && !write_refused[w])
          env.error("core 0 apb", $sformatf(
                    "outer BEGIN accepted in cycle %0d, the access cycle of a mode write that took effect",
                    cycle
                    ));
        if (inside_tx && !write_refused[w])
          env.error("core 0 apb", $sformatf(
                    "mode write in cycle %0d taken while a thread was active", cycle));
        if (!inside_tx && write_refused[w])
          env.error("core 0 apb", $sformatf(
                    "mode write in cycle %0d refused with both threads idle", cycle));
      end
      env.note($sformatf("mode writes against BEGIN: %0d taken, %0d refused", taken, refused));
      check_counters(0);
    end
    finish();
  endtask
endclass
