// APB4 MASTER
class rgl_apb_req;
  bit            write;
  bit     [11:0] addr;
  bit     [31:0] wdata;
  bit     [ 3:0] strb         = 4'hf;
  bit            done;
  bit            aborted;
  bit     [31:0] rdata;
  bit            slverr;
  longint        setup_cycle;
  longint        done_cycle;
endclass

class rgl_apb_master;
  string              name;
  virtual rgl_port_if vif;
  rgl_apb_req         q                                   [$];
  rgl_apb_req         cur;
  int                 phase;  // 0 idle, 1 setup, 2 access
  int                 transfers;

  function new(string name, virtual rgl_port_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  function rgl_apb_req push(bit write, bit [11:0] addr, bit [31:0] wdata = 0, bit [3:0] strb = 4'hf,
                            bit front = 0);
    rgl_apb_req r;
    r = new();
    r.write = write;
    r.addr = addr;
    r.wdata = wdata;
    r.strb = write ? strb : 4'h0;
    if (front) q.push_front(r);
    else q.push_back(r);
    return r;
  endfunction

  // values of cycle cyc
  function void sample (longint cyc);
    if (vif.rst_n !== 1'b1) return;
    if (phase != 2) return;
    if (vif.pready === 1'b1) begin
      cur.rdata  = vif.prdata;
      cur.slverr = (vif.pslverr === 1'b1);
      if (!cur.write && $isunknown(vif.prdata))
        rgl_report::error($sformatf("%s: read of 0x%03h returned unknown bits", name, cur.addr));
      cur.done = 1;
      cur.done_cycle = cyc;
      transfers++;
      cur   = null;
      phase = 0;
    end else begin
      rgl_report::error($sformatf(
                        "%s: PREADY low in the access phase of 0x%03h (the registers have no wait states)",
                        name,
                        cur.addr
                        ));
    end
  endfunction

  // drive cycle cyc; rst_n is this cycle's reset
  function void drive(longint cyc, bit rst_n);
    if (!rst_n) begin
      if (cur != null) begin
        cur.aborted = 1;
        cur.done = 1;
        cur = null;
      end
      phase = 0;
    end else if (phase == 1) phase = 2;
    else if (phase == 0 && q.size() != 0) begin
      cur = q.pop_front();
      cur.setup_cycle = cyc;
      phase = 1;
    end
    vif.psel = (phase != 0);
    vif.penable = (phase == 2);
    vif.pwrite = (cur != null) ? cur.write : 1'b0;
    vif.paddr = (cur != null) ? cur.addr : 12'h0;
    vif.pwdata = (cur != null) ? cur.wdata : 32'h0;
    vif.pstrb = (cur != null) ? cur.strb : 4'h0;
    vif.pprot = 3'b000;
  endfunction
endclass
