`include "rgl_defs.vh"

package fec_beat_pkg;
  import fec_tb_pkg::*;

  localparam int Lanes = 4;
  localparam int BeatBytes = Lanes * `RGL_LANE_BITS / 8;
  localparam int BeatBits = 8 * BeatBytes;
  localparam int Beats = `RGL_FLIT_BYTES / BeatBytes;
  localparam int LastBase = (Beats - 1) * BeatBytes;

  typedef logic [BeatBits-1:0] beat_t;

  // ENCODER
  // Division by g(x) in a two-symbol shift register, one symbol at a time, and the bitwise
  // CRC of the specification model. It shares nothing with the per-beat matrices of the RTL.
  class beat_model;

    // parity bytes 250..255 from bytes 0..249
    static function flit_t rs_encode(flit_t f);
      for (int j = 0; j < Interleaves; j++) begin
        int n = fec_model::symbols(j);
        bit [7:0] high = 8'h00;
        bit [7:0] low = 8'h00;
        for (int s = 0; s < n - 2; s++) begin
          bit [7:0] feedback = f[8*(j+Interleaves*s)+:8] ^ high;
          high = low ^ fec_model::gf_mul(feedback, 8'h03);
          low  = fec_model::gf_mul(feedback, 8'h02);
        end
        f[8*(j+Interleaves*(n-2))+:8] = high;
        f[8*(j+Interleaves*(n-1))+:8] = low;
      end
      return f;
    endfunction

    // CRC field and parity from bytes 0..241
    static function flit_t protect(flit_t f);
      bit [63:0] crc = fec_model::crc64(f, `RGL_CRC_MSG_BYTES);
      for (int i = 0; i < 8; i++) f[8*(`RGL_CRC_BYTE+i)+:8] = crc[63-8*i-:8];
      return rs_encode(f);
    endfunction

    static function bit [7:0] alpha_pow(int exponent);
      bit [7:0] power = 8'h01;
      for (int i = 0; i < exponent; i++) power = fec_model::gf_mul(power, 8'h02);
      return power;
    endfunction

    // a^254 = a^-1
    static function bit [7:0] gf_inverse(bit [7:0] a);
      bit [7:0] power = 8'h01;
      for (int i = 0; i < 254; i++) power = fec_model::gf_mul(power, a);
      return power;
    endfunction

    static function beat_t beat_of(flit_t f, int b);
      return f[BeatBits*b+:BeatBits];
    endfunction

    // A flit that may be good must not carry a reserved used-word count (60 to 62).
    static function flit_t random_flit(bit legal_count = 0);
      flit_t f;
      for (int i = 0; i < `RGL_FLIT_BITS / 32; i++) f[32*i+:32] = $urandom;
      if (legal_count && f[8*`RGL_LP_BYTE+:`RGL_COUNT_W] inside {[60 : 62]})
        f[8*`RGL_LP_BYTE+:`RGL_COUNT_W] = `RGL_COUNT_W'($urandom_range(0, 59));
      return f;
    endfunction

    static function beat_t random_beat();
      beat_t b;
      for (int i = 0; i < BeatBits / 32; i++) b[32*i+:32] = $urandom;
      return b;
    endfunction

    // cycles between the beats of one flit: none at x4, one at x2, three at x1, or random
    static function int beat_gap(int mode);
      case (mode)
        0: return 0;
        1: return 1;
        2: return 3;
        default: return $urandom_range(0, 3);
      endcase
    endfunction

    static function int flit_gap();
      return $urandom_range(0, 1) == 0 ? 0 : $urandom_range(0, 3);
    endfunction

  endclass

  // PLAN
  typedef enum {
    ItemIdle,
    ItemBeat,
    ItemReset
  } item_kind_e;

  class beat_item;
    item_kind_e kind;
    beat_t data;
    bit [1:0] index;
    beat_t expected;  // transmit: the protected beat
    int case_index;  // receive: the case a last beat closes
    string origin;

    function new(item_kind_e kind = ItemIdle);
      this.kind  = kind;
      case_index = -1;
    endfunction
  endclass

  class beat_plan;
    beat_item items[$];
    int cut;
    int resets;

    function void idle(int count);
      for (int i = 0; i < count; i++) begin
        beat_item item = new(ItemIdle);
        items.push_back(item);
      end
    endfunction

    function void reset(int count);
      for (int i = 0; i < count; i++) begin
        beat_item item = new(ItemReset);
        items.push_back(item);
      end
      resets++;
    endfunction

    // beats of a flit in order; data is what goes in, expected what the transmitter sends
    function void flit(flit_t data, flit_t expected, int case_index, string origin, int beats);
      int mode = $urandom_range(0, 3);
      for (int b = 0; b < beats; b++) begin
        beat_item item = new(ItemBeat);
        item.index = 2'(b);
        item.data = beat_model::beat_of(data, b);
        item.expected = beat_model::beat_of(expected, b);
        item.origin = origin;
        if (b == Beats - 1) item.case_index = case_index;
        items.push_back(item);
        if (b < beats - 1) idle(beat_model::beat_gap(mode));
      end
    endfunction

    // Now and then a flit cut short, a reset in mid-traffic, and a gap before the next flit.
    function void between_flits();
      if ($urandom_range(0, 24) == 0) begin
        flit_t f = beat_model::random_flit();
        flit(f, f, -1, "cut flit", $urandom_range(1, Beats - 1));
        cut++;
      end
      if ($urandom_range(0, 59) == 0) begin
        if ($urandom_range(0, 1) == 1) begin
          flit_t f = beat_model::random_flit();
          flit(f, f, -1, "flit cut by reset", $urandom_range(1, Beats - 1));
          cut++;
        end
        reset($urandom_range(1, 3));
      end
    endfunction
  endclass

  // TRANSMIT TEST
  class beat_tx_test;
    virtual fec_beat_tx_if vif;
    vector_set vectors;
    scoreboard score;
    beat_plan plan;
    int flits;
    int beats_checked;
    int model_checks;

    function new(virtual fec_beat_tx_if vif, vector_set vectors);
      this.vif = vif;
      this.vectors = vectors;
      score = new("tx_beat_protect");
      plan = new();
    endfunction

    // Beat 3 carries junk where the CRC and the parity go.
    function void add(flit_t expected, string origin);
      flit_t data = expected;
      for (int i = `RGL_CRC_BYTE; i < `RGL_FLIT_BYTES; i++) data[8*i+:8] = 8'($urandom);
      plan.between_flits();
      plan.flit(data, expected, flits, origin, Beats);
      plan.idle(beat_model::flit_gap());
      flits++;
    endfunction

    function void build(int random_count);
      for (int i = 0; i < vectors.tx_flit.size(); i++) begin
        model_checks++;
        score.check(beat_model::protect(vectors.tx_flit[i]) == vectors.tx_flit[i], $sformatf(
                    "encoder model disagrees with vector %0d", i));
        add(vectors.tx_flit[i], $sformatf("vector %0d", i));
      end
      for (int i = 0; i < random_count; i++) begin
        add(beat_model::protect(beat_model::random_flit()), $sformatf("random %0d", i));
      end
    endfunction

    task automatic drive(beat_item item);
      vif.rst_n <= !(item != null && item.kind == ItemReset);
      if (item != null && item.kind == ItemBeat) begin
        vif.s_beat_valid <= 1'b1;
        vif.s_beat_index <= item.index;
        vif.s_beat_data  <= item.data;
      end else begin
        vif.s_beat_valid <= 1'b0;
        vif.s_beat_index <= 2'($urandom);
        vif.s_beat_data  <= beat_model::random_beat();
      end
    endtask

    // the output in this cycle belongs to the item driven in the cycle before
    function void check(beat_item previous);
      if (previous == null || previous.kind != ItemBeat) begin
        score.check(vif.m_beat_valid === 1'b0, "beat out without a beat in");
        return;
      end
      beats_checked++;
      score.check(vif.m_beat_valid === 1'b1 && vif.m_beat_index === previous.index, $sformatf(
                  "%s beat %0d: valid %b index %0d",
                  previous.origin,
                  previous.index,
                  vif.m_beat_valid,
                  vif.m_beat_index
                  ));
      for (int i = 0; i < BeatBytes; i++) begin
        score.check(vif.m_beat_data[8*i+:8] === previous.expected[8*i+:8], $sformatf(
                    "%s beat %0d byte %0d (flit byte %0d) is %h, expected %h",
                    previous.origin,
                    previous.index,
                    i,
                    BeatBytes * previous.index + i,
                    vif.m_beat_data[8*i+:8],
                    previous.expected[8*i+:8]
                    ));
      end
    endfunction

    task automatic run(int random_count);
      beat_item previous = null;
      build(random_count);
      while (plan.items.size() > 0 || previous != null) begin
        beat_item item = null;
        if (plan.items.size() > 0) item = plan.items.pop_front();
        @(posedge vif.clk);
        drive(item);
        @(negedge vif.clk);
        check(previous);
        previous = item;
      end
      $display("tx_beat_protect: %0d flits, %0d cut, %0d resets, %0d beats, %0d checks, %0d errors",
               flits, plan.cut, plan.resets, beats_checked, score.checks, score.errors);
    endtask
  endclass

  // RECEIVE TEST
  typedef enum {
    MustFix,
    MustFail,
    ModelOnly
  } promise_e;

  class beat_rx_case;
    flit_t received;
    flit_t fixed;  // the model's correction, whatever the outcome
    bit good;
    bit corrected;
    string origin;
  endclass

  class beat_rx_test;
    virtual fec_beat_rx_if vif;
    vector_set vectors;
    scoreboard score;
    beat_plan plan;
    beat_rx_case cases[$];
    beat_rx_case beat_due[int];
    int beat_index_due[int];
    beat_rx_case result_due[int];
    int cycle;
    int goods;
    int bads;
    int fixes;
    int beats_checked;
    int leads;
    int model_checks;
    int promises[3];

    function new(virtual fec_beat_rx_if vif, vector_set vectors);
      this.vif = vif;
      this.vectors = vectors;
      score = new("rx_beat_fec");
      plan = new();
    endfunction

    // the lead beat: the first beat with a payload word that is not zero, when beat 0 has
    // none, or 0 for no lead
    static function int lead_of(flit_t f);
      for (int w = 0; w < `RGL_PAY_WORDS; w++) begin
        if (f[32*w+:32] != 0) return w < BeatBits / 32 ? 0 : w / (BeatBits / 32);
      end
      return 0;
    endfunction

    function void add(flit_t received, string origin);
      beat_rx_case c = new();
      c.received = received;
      c.origin   = origin;
      fec_model::decode(received, c.fixed, c.good, c.corrected);
      plan.between_flits();
      plan.flit(received, received, cases.size(), origin, Beats);
      plan.idle(beat_model::flit_gap());
      cases.push_back(c);
    endfunction

    function void add_vectors();
      for (int i = 0; i < vectors.rx_flit.size(); i++) begin
        flit_t fixed;
        bit good;
        bit corrected;
        fec_model::decode(vectors.rx_flit[i], fixed, good, corrected);
        model_checks++;
        score.check(
            good == vectors.rx_flags[i][0] && corrected == vectors.rx_flags[i][1]
                    && (!good || fixed == vectors.rx_expect[i]),
            $sformatf("model disagrees with vector %0d", i));
        add(vectors.rx_flit[i], $sformatf("vector %0d kind %0d", i, vectors.rx_flags[i][7:4]));
      end
    endfunction

    // byte positions of interleave j where beats meet or fields begin
    static function int hot_position(int j);
      int hot[$];
      int candidates[] = '{
          62,
          63,
          64,
          65,
          126,
          127,
          128,
          129,
          190,
          191,
          192,
          193,
          236,
          237,
          238,
          239,
          240,
          241,
          242,
          243,
          244,
          245,
          246,
          247,
          248,
          249,
          250,
          251,
          252,
          253,
          254,
          255,
          0,
          1,
          2
      };
      foreach (candidates[i]) if (candidates[i] % Interleaves == j) hot.push_back(candidates[i]);
      return hot[$urandom_range(0, hot.size()-1)];
    endfunction

    static function int any_position(int j);
      return j + Interleaves * $urandom_range(0, fec_model::symbols(j) - 1);
    endfunction

    static function flit_t add_byte(flit_t f, int position);
      f[8*position+:8] ^= 8'($urandom_range(1, 255));
      return f;
    endfunction

    // At most one byte in each interleave.
    static function flit_t single_errors(flit_t f, bit hot);
      for (int j = 0; j < Interleaves; j++) begin
        if ($urandom_range(0, 2) != 0) f = add_byte(f, hot ? hot_position(j) : any_position(j));
      end
      return f;
    endfunction

    // Errors injected here on clean flits, each with the outcome the specification
    // promises; patterns without a promise are judged by the model alone.
    // zero the payload words before word 16k, as padding at the start of a flit (k = 4 zeros
    // every payload word)
    static function flit_t lead_flit(flit_t f, int k);
      for (int w = 0; w < `RGL_PAY_WORDS && w < k * BeatBits / 32; w++) f[32*w+:32] = '0;
      return f;
    endfunction

    function void add_random(int count);
      int n = vectors.tx_flit.size();
      for (int i = 0; i < count; i++) begin
        flit_t clean = i % 2 == 0 ? vectors.tx_flit[$urandom_range(
            0, n-1
        )] : beat_model::protect(
            lead_flit(beat_model::random_flit(1), i % 4 == 1 ? $urandom_range(1, 4) : 0)
        );
        flit_t received = clean;
        flit_t fixed;
        bit good;
        bit corrected;
        promise_e promise = MustFix;
        int pattern = $urandom_range(0, 11);
        case (pattern)
          0: ;
          1: received = single_errors(clean, 0);
          2: received = single_errors(clean, 1);
          3: begin
            // a burst of up to three bytes, half of them across a beat boundary
            int start = $urandom_range(0, `RGL_FLIT_BYTES - 3);
            int length = $urandom_range(1, 3);
            if ($urandom_range(0, 1) == 1)
              start = BeatBytes * $urandom_range(1, Beats - 1) - $urandom_range(0, 2);
            for (int b = start; b < start + length; b++) received = add_byte(received, b);
          end
          4: begin
            int j = $urandom_range(0, Interleaves - 1);
            int s0 = $urandom_range(0, fec_model::symbols(j) - 1);
            int s1 = (s0 + $urandom_range(1, fec_model::symbols(j) - 1)) % fec_model::symbols(j);
            // two bytes in interleave j, at most one in the others
            for (int other = 0; other < Interleaves; other++) begin
              if (other != j && $urandom_range(0, 1) == 1)
                received = add_byte(received, any_position(other));
            end
            for (int k = 0; k < 2; k++) begin
              int position = j + Interleaves * (k == 0 ? s0 : s1);
              received[8*position+:8] = clean[8*position+:8] ^ 8'($urandom_range(1, 255));
            end
            promise = MustFail;
          end
          5: begin
            // a valid RS codeword whose CRC no longer matches, then perhaps correctable errors
            flit_t damaged = clean;
            damaged  = add_byte(damaged, $urandom_range(0, `RGL_FEC_BYTE - 1));
            received = beat_model::rs_encode(damaged);
            if ($urandom_range(0, 1) == 1) received = single_errors(received, $urandom_range(0, 1));
            promise = MustFail;
          end
          6: begin
            int errors = $urandom_range(1, 3);
            for (int e = 0; e < errors; e++) begin
              int position = $urandom_range(0, `RGL_FLIT_BITS - 1);
              received[position] = !received[position];
            end
            promise = ModelOnly;
          end
          7: begin
            int errors = $urandom_range(2, 8);
            for (int e = 0; e < errors; e++) begin
              received = add_byte(received, $urandom_range(0, `RGL_FLIT_BYTES - 1));
            end
            promise = ModelOnly;
          end
          8: begin
            // one lane of the four stuck at zero
            int lane = $urandom_range(0, Lanes - 1);
            for (int b = lane; b < `RGL_FLIT_BYTES; b += Lanes) received[8*b+:8] = 8'h00;
            promise = ModelOnly;
          end
          9: begin
            // used-word counts at and inside the reserved range, 60 to 62 making the flit bad
            int counts[] = '{59, 60, 61, 62, 63};
            int count = counts[$urandom_range(0, counts.size()-1)];
            clean[8*`RGL_LP_BYTE+:`RGL_COUNT_W] = `RGL_COUNT_W'(count);
            clean = beat_model::protect(clean);
            received = $urandom_range(0, 1) == 1 ? single_errors(clean, 1) : clean;
            if (count inside {[60 : 62]}) promise = MustFail;
          end
          10: begin
            // Two parity errors in one interleave that read as one error of degree k >= n,
            // outside the shortened code. The message is intact, so only the RS rule can
            // fail the flit.
            int j = $urandom_range(0, Interleaves - 1);
            int n = fec_model::symbols(j);
            int k = $urandom_range(0, 1) == 1 ? n : $urandom_range(n, 254);
            bit [7:0] power = beat_model::alpha_pow(k);
            bit [7:0] high = 8'($urandom_range(1, 255));
            bit [7:0] low = fec_model::gf_mul(
                fec_model::gf_mul(high, power ^ 8'h02), beat_model::gf_inverse(power ^ 8'h01)
            );
            received[8*(j+Interleaves*(n-2))+:8] ^= high;
            received[8*(j+Interleaves*(n-1))+:8] ^= low;
            promise = MustFail;
          end
          default: begin
            // errors in the link payload, CRC field and parity
            int errors = $urandom_range(1, 4);
            for (int e = 0; e < errors; e++) begin
              received = add_byte(received, $urandom_range(`RGL_LP_BYTE, `RGL_FLIT_BYTES - 1));
            end
            promise = ModelOnly;
          end
        endcase
        fec_model::decode(received, fixed, good, corrected);
        promises[promise]++;
        if (promise == MustFix) begin
          model_checks++;
          score.check(good && fixed == clean && corrected == (received != clean), $sformatf(
                      "model fails correctable pattern %0d of random %0d", pattern, i));
        end else if (promise == MustFail) begin
          model_checks++;
          score.check(!good, $sformatf("model passes bad pattern %0d of random %0d", pattern, i));
        end
        add(received, $sformatf("random %0d pattern %0d", i, pattern));
      end
    endfunction

    task automatic drive(beat_item item);
      vif.rst_n <= !(item != null && item.kind == ItemReset);
      if (item != null && item.kind == ItemBeat) begin
        vif.s_beat_valid <= 1'b1;
        vif.s_beat_index <= item.index;
        vif.s_beat_data  <= item.data;
      end else begin
        vif.s_beat_valid <= 1'b0;
        vif.s_beat_index <= 2'($urandom);
        vif.s_beat_data  <= beat_model::random_beat();
      end
    endtask

    // Beat b of a flit whose last beat goes in in cycle R1 is out in R1+1+b, the check
    // result in R1+3. A reset drops whatever is due after it.
    function void schedule(beat_item item);
      if (item == null) return;
      if (item.kind == ItemReset) begin
        int due[$];
        foreach (beat_due[c]) if (c > cycle) due.push_back(c);
        foreach (due[i]) begin
          beat_due.delete(due[i]);
          beat_index_due.delete(due[i]);
        end
        due.delete();
        foreach (result_due[c]) if (c > cycle) due.push_back(c);
        foreach (due[i]) result_due.delete(due[i]);
      end
      if (item.kind == ItemBeat && item.case_index >= 0) begin
        for (int b = 0; b < Beats; b++) begin
          beat_due[cycle+1+b] = cases[item.case_index];
          beat_index_due[cycle+1+b] = b;
        end
        result_due[cycle+3] = cases[item.case_index];
      end
    endfunction

    function void check();
      if (beat_due.exists(cycle)) begin
        beat_rx_case c = beat_due[cycle];
        int b = beat_index_due[cycle];
        beat_t expected = beat_model::beat_of(c.fixed, b);
        beats_checked++;
        score.check(vif.m_beat_valid === 1'b1 && vif.m_beat_index === 2'(b), $sformatf(
                    "%s: beat %0d not out in its cycle (valid %b index %0d)",
                    c.origin,
                    b,
                    vif.m_beat_valid,
                    vif.m_beat_index
                    ));
        for (int i = 0; i < BeatBytes; i++) begin
          score.check(vif.m_beat_data[8*i+:8] === expected[8*i+:8], $sformatf(
                      "%s: flit byte %0d is %h, expected %h (received %h, good %b)",
                      c.origin,
                      BeatBytes * b + i,
                      vif.m_beat_data[8*i+:8],
                      expected[8*i+:8],
                      c.received[8*(BeatBytes*b+i)+:8],
                      c.good
                      ));
        end
        if (b == 0) begin
          int lead = lead_of(c.fixed);
          score.check(vif.flit_count === c.fixed[8*`RGL_LP_BYTE+:`RGL_COUNT_W], $sformatf(
                      "%s: used-word count %0d, expected %0d",
                      c.origin,
                      vif.flit_count,
                      c.fixed[8*`RGL_LP_BYTE+:`RGL_COUNT_W]
                      ));
          score.check(vif.lead_valid === (lead != 0) && (lead == 0 || (vif.lead_beat === 2'(lead)
              && vif.lead_data === beat_model::beat_of(c.fixed, lead))), $sformatf(
                      "%s: lead valid %b beat %0d, expected beat %0d", c.origin, vif.lead_valid,
                      vif.lead_beat, lead));
          if (lead != 0) leads++;
        end else begin
          score.check(vif.lead_valid === 1'b0, $sformatf(
                      "%s: lead with beat %0d", c.origin, b));
        end
        beat_due.delete(cycle);
        beat_index_due.delete(cycle);
      end else begin
        score.check(vif.m_beat_valid === 1'b0, $sformatf(
                    "beat out in cycle %0d without a flit", cycle));
      end
      if (result_due.exists(cycle)) begin
        beat_rx_case c = result_due[cycle];
        score.check(vif.lp_valid === 1'b1, $sformatf("%s: no result", c.origin));
        score.check(vif.good === c.good, $sformatf(
                    "%s: good %b, expected %b", c.origin, vif.good, c.good));
        score.check(vif.ev_bad === !c.good, $sformatf("%s: bad event %b", c.origin, vif.ev_bad));
        score.check(vif.ev_corrected === c.corrected, $sformatf(
                    "%s: corrected event %b, expected %b", c.origin, vif.ev_corrected, c.corrected
                    ));
        score.check(
            vif.lp === c.fixed[8*`RGL_LP_BYTE+:`RGL_LP_W], $sformatf(
            "%s: link payload %h, expected %h", c.origin, vif.lp, c.fixed[8*`RGL_LP_BYTE+:`RGL_LP_W]
            ));
        if (c.good) goods++;
        else bads++;
        if (c.corrected) fixes++;
        result_due.delete(cycle);
      end else begin
        score.check({vif.lp_valid, vif.good, vif.ev_bad, vif.ev_corrected} === 4'b0000, $sformatf(
                    "result in cycle %0d without a flit", cycle));
      end
    endfunction

    task automatic run(int random_count);
      add_vectors();
      add_random(random_count);
      cycle = 0;
      while (plan.items.size() > 0 || beat_due.size() > 0 || result_due.size() > 0) begin
        beat_item item = null;
        if (plan.items.size() > 0) item = plan.items.pop_front();
        @(posedge vif.clk);
        drive(item);
        schedule(item);
        @(negedge vif.clk);
        check();
        cycle++;
      end
      $display(
          "rx_beat_fec: %0d flits (%0d good, %0d corrected, %0d bad), %0d cut, %0d resets, %0d must fix, %0d must fail, %0d model only, %0d beats, %0d leads, %0d model checks, %0d checks, %0d errors",
          cases.size(), goods, fixes, bads, plan.cut, plan.resets, promises[MustFix],
          promises[MustFail], promises[ModelOnly], beats_checked, leads, model_checks,
          score.checks, score.errors);
      score.check(leads > 0, "no flit with a lead beat");
    endtask
  endclass

endpackage
