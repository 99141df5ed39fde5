class ewh_apb_driver;
  localparam logic [11:0] ControlOffset = 12'h008;
  localparam logic [11:0] StatusOffset = 12'h014;
  localparam logic [11:0] PredictorOffset = 12'h01C;
  localparam logic [11:0] HoldCapOffset = 12'h020;
  localparam logic [11:0] VersionOffset = 12'h004;
  localparam logic [11:0] ErrStatusOffset = 12'h080;
  localparam logic [11:0] ErrIrqEnableOffset = 12'h084;
  localparam logic [11:0] ErrLogOffset = 12'h088;
  localparam logic [11:0] ErrLogLineOffset = 12'h08C;
  localparam logic [11:0] ErrLogLineHighOffset = 12'h090;
  localparam logic [11:0] ErrTagCorrectedOffset = 12'h094;
  localparam logic [11:0] ErrTagUncorrectedOffset = 12'h098;
  localparam logic [11:0] ErrDataCorrectedOffset = 12'h09C;
  localparam logic [11:0] ErrDataUncorrectedOffset = 12'h0A0;
  localparam logic [11:0] ErrInjectOffset = 12'h0A4;
  localparam logic [31:0] ErrorVersion = 32'h0000_0101;

  ewh_env            env;
  virtual ewh_apb_if vif;
  int                core;
  int                wait_states;
  longint            last_access;

  function new(ewh_env env, int core);
    this.env  = env;
    this.core = core;
  endfunction

  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
  endfunction

  task access (bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
               output bit error);
    @(env.cycle_done);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    @(env.cycle_done);
    vif.penable <= 1'b1;
    forever begin
      @(env.cycle_done);
      if (vif.pready) break;
      wait_states++;
      if (wait_states == 1)
        env.error($sformatf("core %0d apb", core), $sformatf("wait state at offset %h", addr));
    end
    rdata = vif.prdata;
    error = vif.pslverr;
    last_access = env.cycle;
    idle();
  endtask

  task write(logic [11:0] addr, logic [31:0] data, output bit error);
    logic [31:0] unused;
    access (1, addr, data, unused, error);
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, output bit error);
    access (0, addr, '0, data, error);
  endtask

  // write a register and expect it to take effect or to be refused
  task write_expect(logic [11:0] addr, logic [31:0] data, bit refused);
    bit error;
    write(addr, data, error);
    if (error != refused)
      env.error(
          $sformatf("core %0d apb", core), $sformatf(
          "write %h to offset %h answered PSLVERR %0d, expected %0d", data, addr, error, refused));
  endtask

  function logic [11:0] held_begins_offset(int thread);
    return 12'h024 + 12'(8 * thread);
  endfunction

  function logic [11:0] held_cycles_offset(int thread);
    return 12'h028 + 12'(8 * thread);
  endfunction

  task read_held(int thread, output logic [31:0] begins, output logic [31:0] cycles);
    bit error;
    read(held_begins_offset(thread), begins, error);
    if (error) env.error($sformatf("core %0d apb", core), "HELD_BEGINS read answered PSLVERR");
    read(held_cycles_offset(thread), cycles, error);
    if (error) env.error($sformatf("core %0d apb", core), "HELD_CYCLES read answered PSLVERR");
  endtask

  function logic [11:0] aborts_offset(int thread, abort_cause_e cause);
    return 12'h040 + 12'(32 * thread + 4 * int'(cause));
  endfunction

  task read_value(logic [11:0] addr, output logic [31:0] data);
    bit error;
    read(addr, data, error);
    if (error)
      env.error($sformatf("core %0d apb", core), $sformatf(
                "read of offset %h answered PSLVERR", addr));
  endtask

  task read_expect(logic [11:0] addr, logic [31:0] expected, bit refused = 0);
    bit error;
    logic [31:0] data;
    read(addr, data, error);
    if (error != refused || data !== expected)
      env.error($sformatf("core %0d apb", core), $sformatf(
                "read of offset %h returned %h PSLVERR %0d, expected %h PSLVERR %0d",
                addr,
                data,
                error,
                expected,
                refused
                ));
  endtask
endclass
