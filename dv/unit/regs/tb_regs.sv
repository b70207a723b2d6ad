// Unit testbench of the APB register file against a register model built from the map.

`timescale 1ns / 1ps

interface regs_if (
    input logic clk
);
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  logic [19:0] events;
  logic [ 7:0] int_events;  // ev_* inputs in INT_STATUS bit order
  logic [ 1:0] link_state;
  logic        phy_ready;
  logic [ 1:0] width;
  logic [ 2:0] l0p_state;
  logic [ 1:0] l0p_outcome;

  logic [15:0] replay_timer;
  logic [ 7:0] replay_limit;
  logic [15:0] nak_retry;
  logic [ 8:0] hold_room;
  logic [ 7:0] held_repeat;
  logic [ 7:0] bad_limit;
  logic [15:0] l0p_ack_limit;
  logic [15:0] l0p_abandon_limit;
  logic [15:0] init_timeout;
  logic        l0p_req;
  logic [ 1:0] l0p_width;
  logic        l0p_prio;
  logic        retrain_req;
endinterface

// REGISTER MAP
// Offsets, masks and reset values of the register map of the interface specification.
typedef enum {
  K_RO,
  K_RW,
  K_W1C,
  K_CONTROL,
  K_REQUEST,
  K_STATUS,
  K_L0P_STATUS,
  K_COUNTER
} reg_kind_e;

class reg_entry;
  string name;
  bit [11:0] offset;
  reg_kind_e kind;
  bit [31:0] mask;  // bits that hold state
  bit [31:0] reset_value;

  function new(string name, bit [11:0] offset, reg_kind_e kind, bit [31:0] mask,
               bit [31:0] reset_value);
    this.name = name;
    this.offset = offset;
    this.kind = kind;
    this.mask = mask;
    this.reset_value = reset_value;
  endfunction
endclass

class reg_map;
  reg_entry entries[$];
  int counters;

  function void add(string name, bit [11:0] offset, reg_kind_e kind, bit [31:0] mask,
                    bit [31:0] reset_value);
    reg_entry entry = new(name, offset, kind, mask, reset_value);
    entries.push_back(entry);
  endfunction

  function new(int lanes);
    bit [31:0] build;
    counters = 20;
    build = (lanes == 16) ? 32'h0100_0810 : 32'h0040_0204;
    add("ID", 12'h000, K_RO, 32'hffff_ffff, 32'h5247_4c01);
    add("BUILD", 12'h004, K_RO, 32'hffff_ffff, build);
    add("CONTROL", 12'h008, K_CONTROL, 32'h0, 32'h0);
    add("STATUS", 12'h00c, K_STATUS, 32'h0, 32'h0);
    add("INT_STATUS", 12'h010, K_W1C, 32'h0000_00ff, 32'h0);
    add("INT_ENABLE", 12'h014, K_RW, 32'h0000_00ff, 32'h0);
    add("REPLAY_TIMER", 12'h020, K_RW, 32'h0000_ffff, 512);
    add("REPLAY_LIMIT", 12'h024, K_RW, 32'h0000_00ff, 4);
    add("NAK_RETRY", 12'h028, K_RW, 32'h0000_ffff, 400);
    add("HOLD_ROOM", 12'h02c, K_RW, 32'h0000_01ff, 8);
    add("L0P_ACK_LIMIT", 12'h030, K_RW, 32'h0000_ffff, 438);
    add("L0P_ABANDON_LIMIT", 12'h034, K_RW, 32'h0000_ffff, 875);
    add("INIT_TIMEOUT", 12'h038, K_RW, 32'h0000_ffff, 2048);
    add("HELD_REPEAT", 12'h03c, K_RW, 32'h0000_00ff, 16);
    add("L0P_REQUEST", 12'h040, K_REQUEST, 32'h0000_0007, 32'h0);
    add("L0P_STATUS", 12'h044, K_L0P_STATUS, 32'h0, 32'h0);
    add("BAD_LIMIT", 12'h048, K_RW, 32'h0000_00ff, 32);
    for (int i = 0; i < counters; i++) begin
      add($sformatf("COUNTER%0d", i), 12'h100 + 12'(4 * i), K_COUNTER, 32'hffff_ffff, 32'h0);
    end
  endfunction

  // index of the entry at a word address, -1 when unmapped
  function int find(bit [11:0] address);
    bit [11:0] word = {address[11:2], 2'b00};
    foreach (entries[i]) if (entries[i].offset == word) return i;
    return -1;
  endfunction

  function reg_entry by_name(string name);
    foreach (entries[i]) if (entries[i].name == name) return entries[i];
    $fatal(1, "no register %s", name);
    return null;
  endfunction
endclass

// REGISTER MODEL
// Steps once per clock edge from the signals the DUT samples at that edge.
class regs_model;
  reg_map map;
  bit [31:0] value[];  // per entry
  bit retrain_pulse;  // expected in the cycle after the edge
  bit request_pulse;

  function new(reg_map map);
    this.map = map;
    value = new[map.entries.size()];
    reset();
  endfunction

  function void reset();
    foreach (map.entries[i]) value[i] = map.entries[i].reset_value;
    retrain_pulse = 0;
    request_pulse = 0;
  endfunction

  function bit [31:0] get(string name);
    return value[map.find(map.by_name(name).offset)];
  endfunction

  function bit [31:0] read_value(bit [11:0] address, bit [1:0] link_state, bit phy_ready,
                                 bit [1:0] width, bit [2:0] l0p_state, bit [1:0] l0p_outcome);
    int i = map.find(address);
    if (i < 0) return 0;
    case (map.entries[i].kind)
      K_CONTROL: return 0;
      K_STATUS: return {24'd0, l0p_state, width, phy_ready, link_state};
      K_L0P_STATUS: return {25'd0, width, l0p_outcome, l0p_state};
      default: return value[i] & map.entries[i].mask;
    endcase
  endfunction

  function void step(bit rst_n, bit access, bit write, bit [11:0] address, bit [31:0] wdata,
                     bit [3:0] strobe, bit [19:0] events, bit [7:0] int_events);
    bit [31:0] strobe_mask;
    int i;
    int int_index;
    bit [31:0] clear;
    if (!rst_n) begin
      reset();
      return;
    end
    strobe_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    retrain_pulse = 0;
    request_pulse = 0;
    clear = 0;
    i = (access && write) ? map.find(address) : -1;
    if (i >= 0) begin
      case (map.entries[i].kind)
        K_RW, K_REQUEST:
        value[i] = ((value[i] & ~strobe_mask) | (wdata & strobe_mask)) & map.entries[i].mask;
        K_W1C: clear = wdata & strobe_mask;
        default: ;
      endcase
      if (map.entries[i].kind == K_CONTROL) retrain_pulse = wdata[0] & strobe[0];
      if (map.entries[i].kind == K_REQUEST) request_pulse = wdata[31] & strobe[3];
    end
    int_index = map.find(12'h010);
    value[int_index] = (value[int_index] & ~clear) | {24'd0, int_events};
    for (int c = 0; c < map.counters; c++) begin
      int k = map.find(12'h100 + 12'(4 * c));
      if (k == i) value[k] = {31'd0, events[c]};
      else value[k] = value[k] + {31'd0, events[c]};
    end
  endfunction

  function bit irq();
    return |(get("INT_STATUS") & get("INT_ENABLE") & 32'hff);
  endfunction
endclass

// APB MASTER
class apb_master;
  virtual regs_if vif;
  int transfers;

  function new(virtual regs_if vif);
    this.vif = vif;
  endfunction

  task idle(int cycles);
    repeat (cycles) @(negedge vif.clk);
  endtask

  // One transfer. Signals change at the falling edge. ev and int_ev are driven during the
  // access cycle. Returns 0 if a reset cut the transfer short.
  task automatic transfer(bit write, bit [11:0] address, bit [31:0] wdata, bit [3:0] strobe,
                          output bit [31:0] rdata, output bit error, input bit [19:0] ev = 0,
                          input bit [7:0] int_ev = 0, output bit done);
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = address;
    vif.pwdata = write ? wdata : $urandom;
    vif.pstrb = write ? strobe : 4'h0;
    vif.pprot = 3'($urandom);
    @(negedge vif.clk);
    vif.penable = 1;
    vif.events = ev;
    vif.int_events = int_ev;
    #2;
    done  = vif.pready;
    rdata = vif.prdata;
    error = vif.pslverr;
    @(negedge vif.clk);
    vif.events = 0;
    vif.int_events = 0;
    vif.psel = 0;
    vif.penable = 0;
    transfers++;
  endtask
endclass

// TESTS
class regs_test;
  virtual regs_if vif;
  reg_map map;
  regs_model model;
  apb_master master;
  int checks;
  int failures;
  int lanes;

  function new(virtual regs_if vif, int lanes);
    this.vif = vif;
    this.lanes = lanes;
    map = new(lanes);
    model = new(map);
    master = new(vif);
  endfunction

  function void expect_equal(string what, bit [31:0] got, bit [31:0] want);
    checks++;
    if (got !== want) begin
      failures++;
      $error("%s: got 0x%08h, expected 0x%08h", what, got, want);
    end
  endfunction

  // read through the master and compare with the model at the access cycle
  task automatic read(bit [11:0] address, output bit [31:0] data);
    bit err;
    bit done;
    master.transfer(0, address, 0, 0, data, err, 0, 0, done);
    expect_equal($sformatf("PREADY of read 0x%03h", address), done, 1);
  endtask

  task automatic write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe = 4'hf,
                       bit [19:0] ev = 0, bit [7:0] int_ev = 0);
    bit [31:0] rdata;
    bit err;
    bit done;
    master.transfer(1, address, data, strobe, rdata, err, ev, int_ev, done);
    expect_equal($sformatf("PREADY of write 0x%03h", address), done, 1);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge vif.clk);
    vif.rst_n = 0;
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1;
  endtask

  // every register reads its reset value
  task automatic test_reset_values();
    bit [31:0] data;
    foreach (map.entries[i]) begin
      read(map.entries[i].offset, data);
      if (map.entries[i].kind inside {K_RO, K_RW, K_W1C, K_REQUEST, K_CONTROL, K_COUNTER}) begin
        expect_equal({"reset value of ", map.entries[i].name}, data, map.entries[i].reset_value);
      end
    end
  endtask

  // each RW field takes random data, masked, under every strobe pattern
  task automatic test_read_write();
    bit [31:0] data;
    bit [31:0] old_value;
    foreach (map.entries[i]) begin
      if (map.entries[i].kind != K_RW && map.entries[i].kind != K_REQUEST) continue;
      for (int pattern = 0; pattern < 16; pattern++) begin
        bit [31:0] wdata = $urandom;
        bit [31:0] mask = {{8{pattern[3]}}, {8{pattern[2]}}, {8{pattern[1]}}, {8{pattern[0]}}};
        if (map.entries[i].kind == K_REQUEST) wdata[31] = 0;
        read(map.entries[i].offset, old_value);
        write(map.entries[i].offset, wdata, 4'(pattern));
        read(map.entries[i].offset, data);
        expect_equal({"strobed write of ", map.entries[i].name}, data,
                     ((old_value & ~mask) | (wdata & mask)) & map.entries[i].mask);
      end
    end
  endtask

  // reserved addresses: PSLVERR, reads 0, writes ignored
  task automatic test_unmapped();
    bit [31:0] data;
    bit err;
    bit done;
    bit [31:0] snapshot[];
    snapshot = new[map.entries.size()];
    foreach (map.entries[i]) snapshot[i] = model.value[i];
    for (int n = 0; n < 200; n++) begin
      bit [11:0] address;
      do address = 12'($urandom); while (map.find(address) >= 0);
      master.transfer(n % 2, address, $urandom, 4'hf, data, err, 0, 0, done);
      expect_equal($sformatf("PSLVERR at 0x%03h", address), err, 1);
      expect_equal($sformatf("PREADY at 0x%03h", address), done, 1);
      if (n % 2 == 0) expect_equal($sformatf("read of unmapped 0x%03h", address), data, 0);
    end
    foreach (map.entries[i]) begin
      if (map.entries[i].kind inside {K_RW, K_REQUEST}) begin
        read(map.entries[i].offset, data);
        expect_equal({"unchanged by unmapped writes: ", map.entries[i].name}, data,
                     snapshot[i] & map.entries[i].mask);
      end
    end
    // mapped offsets with address bits 1:0 set reach the same register without error
    foreach (map.entries[i]) begin
      master.transfer(0, map.entries[i].offset | 12'($urandom_range(1, 3)), 0, 0, data, err, 0, 0,
                      done);
      expect_equal({"no PSLVERR at ", map.entries[i].name}, err, 0);
    end
  endtask

  // counters count, clear on any write and keep an event of the clearing cycle
  task automatic test_counters();
    bit [31:0] data;
    for (int c = 0; c < map.counters; c++) begin
      bit [11:0] offset = 12'h100 + 12'(4 * c);
      int pulses = $urandom_range(1, 9);
      write(offset, 0, 4'($urandom));
      for (int p = 0; p < pulses; p++) begin
        @(negedge vif.clk);
        vif.events[c] = 1;
        @(negedge vif.clk);
        vif.events[c] = 0;
      end
      read(offset, data);
      expect_equal($sformatf("counter %0d after %0d events", c, pulses), data, pulses);
      // write meets event: reads 1 afterwards
      write(offset, $urandom, 4'($urandom), 20'(1) << c);
      read(offset, data);
      expect_equal($sformatf("counter %0d cleared in its event cycle", c), data, 1);
      // a write with no strobe still clears
      write(offset, $urandom, 4'h0);
      read(offset, data);
      expect_equal($sformatf("counter %0d cleared without strobes", c), data, 0);
    end
  endtask

  // interrupt set, mask, clear and set-wins
  task automatic test_interrupts();
    bit [31:0] data;
    write(12'h010, 32'hff);
    write(12'h014, 32'h00);
    for (int b = 0; b < 8; b++) begin
      write(12'h014, 32'h00);
      @(negedge vif.clk);
      vif.int_events[b] = 1;
      @(negedge vif.clk);
      vif.int_events[b] = 0;
      read(12'h010, data);
      expect_equal($sformatf("INT_STATUS bit %0d set", b), data, 32'h1 << b);
      expect_equal("irq masked", vif.irq, 0);
      write(12'h014, 32'h1 << b);
      expect_equal($sformatf("irq enabled bit %0d", b), vif.irq, 1);
      write(12'h014, ~(32'h1 << b));
      expect_equal($sformatf("irq other bits %0d", b), vif.irq, 0);
      write(12'h014, 32'hff);
      write(12'h010, 32'h1 << b, 4'he);
      read(12'h010, data);
      expect_equal($sformatf("INT_STATUS bit %0d kept without strobe", b), data, 32'h1 << b);
      write(12'h010, 32'h1 << b, 4'h1, 0, 8'h1 << b);
      read(12'h010, data);
      expect_equal($sformatf("INT_STATUS bit %0d set wins", b), data, 32'h1 << b);
      write(12'h010, 32'h1 << b);
      read(12'h010, data);
      expect_equal($sformatf("INT_STATUS bit %0d cleared", b), data, 0);
      expect_equal("irq after clear", vif.irq, 0);
    end
    write(12'h014, 32'h00);
  endtask

  // control pulses and the L0p request fields
  task automatic test_pulses();
    bit [31:0] data;
    write(12'h008, 32'h1, 4'h1);
    read(12'h008, data);
    expect_equal("CONTROL reads 0", data, 0);
    write(12'h008, 32'h1, 4'he);
    write(12'h040, 32'h8000_0006);
    expect_equal("L0P_REQUEST width", vif.l0p_width, 2);
    expect_equal("L0P_REQUEST priority", vif.l0p_prio, 1);
    read(12'h040, data);
    expect_equal("L0P_REQUEST go reads 0", data, 32'h6);
    write(12'h040, 32'h8000_0001, 4'h7);
  endtask

  // random traffic with events, status changes and resets in mid-transfer
  task automatic test_random(int transfers);
    bit [31:0] data;
    bit err;
    bit done;
    for (int n = 0; n < transfers; n++) begin
      bit [11:0] address;
      int pick = $urandom_range(0, 9);
      if (pick < 8) address = map.entries[$urandom_range(0, map.entries.size()-1)].offset;
      else address = 12'($urandom);
      if ($urandom_range(0, 3) == 0) address[1:0] = 2'($urandom);
      vif.link_state = 2'($urandom);
      vif.phy_ready = 1'($urandom);
      vif.width = 2'($urandom);
      vif.l0p_state = 3'($urandom);
      vif.l0p_outcome = 2'($urandom);
      if ($urandom_range(0, 99) == 0) begin
        fork
          master.transfer(1'($urandom), address, $urandom, 4'($urandom), data, err, 20'($urandom),
                          8'($urandom), done);
          begin
            @(negedge vif.clk);
            vif.rst_n = 0;
            repeat ($urandom_range(1, 4)) @(negedge vif.clk);
            vif.rst_n = 1;
          end
        join
        checks++;
        if (done) begin
          failures++;
          $error("transfer completed while in reset");
        end
      end else begin
        master.transfer(1'($urandom), address, $urandom, 4'($urandom), data, err, 20'($urandom),
                        8'($urandom), done);
      end
      if ($urandom_range(0, 3) == 0) master.idle($urandom_range(1, 3));
    end
  endtask

  // accesses in the first cycle after reset: setup there, and access there
  task automatic test_first_cycle();
    bit [31:0] data;
    bit err;
    bit done;
    apply_reset(3);
    // setup phase in the first cycle after reset
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = 1;
    vif.paddr = 12'h020;
    vif.pwdata = 32'h1234;
    vif.pstrb = 4'hf;
    @(negedge vif.clk);
    vif.penable = 1;
    #2;
    expect_equal("PREADY in the second cycle after reset", vif.pready, 1);
    @(negedge vif.clk);
    vif.psel = 0;
    vif.penable = 0;
    read(12'h020, data);
    expect_equal("write set up in the first cycle after reset", data, 32'h1234);
    // access phase in the first cycle after reset, setup while in reset
    @(negedge vif.clk);
    vif.rst_n = 0;
    @(negedge vif.clk);
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = 1;
    vif.paddr = 12'h024;
    vif.pwdata = 32'h55;
    vif.pstrb = 4'hf;
    #2;
    expect_equal("PREADY low in reset", vif.pready, 0);
    @(negedge vif.clk);
    vif.rst_n   = 1;
    vif.penable = 1;
    #2;
    expect_equal("PREADY in the first cycle after reset", vif.pready, 1);
    @(negedge vif.clk);
    vif.psel = 0;
    vif.penable = 0;
    read(12'h024, data);
    expect_equal("write accessed in the first cycle after reset", data, 32'h55);
    read(12'h020, data);
    expect_equal("reset value after second reset", data, 512);
  endtask
endclass

module tb_regs;
  localparam LANES = 16;

  logic clk = 0;
  always #5 clk = ~clk;

  regs_if vif (.clk(clk));

  rgl_regs #(
      .LANES(LANES)
  ) dut (
      .clk              (clk),
      .rst_n            (vif.rst_n),
      .s_apb_psel       (vif.psel),
      .s_apb_penable    (vif.penable),
      .s_apb_pwrite     (vif.pwrite),
      .s_apb_paddr      (vif.paddr),
      .s_apb_pwdata     (vif.pwdata),
      .s_apb_pstrb      (vif.pstrb),
      .s_apb_pprot      (vif.pprot),
      .s_apb_prdata     (vif.prdata),
      .s_apb_pready     (vif.pready),
      .s_apb_pslverr    (vif.pslverr),
      .irq              (vif.irq),
      .events           (vif.events),
      .link_state       (vif.link_state),
      .ev_link_up       (vif.int_events[0]),
      .ev_link_down     (vif.int_events[1]),
      .ev_bad_flit      (vif.int_events[2]),
      .ev_replay        (vif.int_events[3]),
      .ev_retrain       (vif.int_events[4]),
      .ev_l0p_done      (vif.int_events[5]),
      .ev_l0p_fail      (vif.int_events[6]),
      .ev_protocol      (vif.int_events[7]),
      .phy_ready        (vif.phy_ready),
      .width            (vif.width),
      .l0p_state        (vif.l0p_state),
      .l0p_outcome      (vif.l0p_outcome),
      .replay_timer     (vif.replay_timer),
      .replay_limit     (vif.replay_limit),
      .nak_retry        (vif.nak_retry),
      .hold_room        (vif.hold_room),
      .held_repeat      (vif.held_repeat),
      .bad_limit        (vif.bad_limit),
      .l0p_ack_limit    (vif.l0p_ack_limit),
      .l0p_abandon_limit(vif.l0p_abandon_limit),
      .init_timeout     (vif.init_timeout),
      .l0p_req          (vif.l0p_req),
      .l0p_width        (vif.l0p_width),
      .l0p_prio         (vif.l0p_prio),
      .retrain_req      (vif.retrain_req)
  );

  regs_test test;
  longint cycle;

  // MODEL STEP AND PER-CYCLE CHECKS
  // Signals are driven at the falling edge, so at the rising edge they are what the DUT takes.
  bit [31:0] expect_read;
  bit expect_error;
  always @(posedge clk) begin
    if (test != null) begin
      cycle++;
      test.model.step(vif.rst_n, vif.psel & vif.penable & vif.pready, vif.pwrite, vif.paddr,
                      vif.pwdata, vif.pstrb, vif.events, vif.int_events);
    end
  end

  // read data and error against the model, before the edge that completes the access
  always @(negedge clk) begin
    if (test != null) begin
      #3;
      if (vif.psel && vif.penable && vif.pready) begin
        expect_read = vif.pwrite ? 0 : test.model.read_value(
            vif.paddr, vif.link_state, vif.phy_ready, vif.width, vif.l0p_state, vif.l0p_outcome);
        expect_error = (test.map.find(vif.paddr) < 0);
        test.expect_equal($sformatf("PSLVERR at 0x%03h", vif.paddr), vif.pslverr, expect_error);
        if (!vif.pwrite)
          test.expect_equal($sformatf("read 0x%03h", vif.paddr), vif.prdata, expect_read);
      end
      test.expect_equal("PREADY follows reset", vif.pready, vif.rst_n);
      test.expect_equal("irq", vif.irq, test.model.irq());
      test.expect_equal("retrain pulse", vif.retrain_req, test.model.retrain_pulse);
      test.expect_equal("L0p request pulse", vif.l0p_req, test.model.request_pulse);
      test.expect_equal("REPLAY_TIMER output", vif.replay_timer, test.model.get("REPLAY_TIMER"));
      test.expect_equal("REPLAY_LIMIT output", vif.replay_limit, test.model.get("REPLAY_LIMIT"));
      test.expect_equal("NAK_RETRY output", vif.nak_retry, test.model.get("NAK_RETRY"));
      test.expect_equal("HOLD_ROOM output", vif.hold_room, test.model.get("HOLD_ROOM"));
      test.expect_equal("HELD_REPEAT output", vif.held_repeat, test.model.get("HELD_REPEAT"));
      test.expect_equal("BAD_LIMIT output", vif.bad_limit, test.model.get("BAD_LIMIT"));
      test.expect_equal("L0P_ACK_LIMIT output", vif.l0p_ack_limit, test.model.get("L0P_ACK_LIMIT"));
      test.expect_equal("L0P_ABANDON_LIMIT output", vif.l0p_abandon_limit, test.model.get(
                        "L0P_ABANDON_LIMIT"));
      test.expect_equal("INIT_TIMEOUT output", vif.init_timeout, test.model.get("INIT_TIMEOUT"));
      test.expect_equal("L0P_REQUEST width output", vif.l0p_width, test.model.get("L0P_REQUEST"
                        ) & 3);
      test.expect_equal("L0P_REQUEST priority output", vif.l0p_prio, (test.model.get("L0P_REQUEST"
                        ) >> 2) & 1);
    end
  end

  initial begin
    int phase_failures;
    vif.rst_n = 0;
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
    vif.pstrb = 0;
    vif.pprot = 0;
    vif.events = 0;
    vif.int_events = 0;
    vif.link_state = 0;
    vif.phy_ready = 0;
    vif.width = 0;
    vif.l0p_state = 0;
    vif.l0p_outcome = 0;
    test = new(vif, LANES);
    repeat (4) @(negedge clk);
    vif.rst_n = 1;

    test.test_reset_values();
    test.test_read_write();
    test.test_unmapped();
    test.test_counters();
    test.test_interrupts();
    test.test_pulses();
    test.test_random(3000);
    test.test_first_cycle();
    test.apply_reset(2);
    test.test_reset_values();
    repeat (4) @(negedge clk);

    if (test.checks < 10000) begin
      test.failures++;
      $error("only %0d checks ran", test.checks);
    end
    $display("%s regs: %0d checks, %0d transfers, %0d cycles", test.failures ? "FAIL" : "PASS",
             test.checks, test.master.transfers, cycle);
    $display("%0d passed, %0d failed", test.checks - test.failures, test.failures);
    $finish;
  end

  // cycle watchdog
  initial begin
    #5ms;
    $error("watchdog: the test did not finish");
    $finish;
  end
endmodule
