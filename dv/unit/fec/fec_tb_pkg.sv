`include "rgl_defs.vh"

package fec_tb_pkg;

  typedef logic [`RGL_FLIT_BITS-1:0] flit_t;

  localparam int PayBytes = `RGL_PAY_BITS / 8;
  localparam int Interleaves = `RGL_RS_INTERLEAVES;

  // SPECIFICATION MODEL
  // Written from the specification alone: bitwise CRC, Horner syndromes and a search for
  // the error position, so it shares nothing with the constant matrices of the RTL.
  class fec_model;

    static function bit [7:0] gf_mul(bit [7:0] a, bit [7:0] b);
      bit [7:0] product = 8'h00;
      for (int i = 0; i < 8; i++) begin
        if (b[i]) product ^= a;
        a = {a[6:0], 1'b0} ^ (a[7] ? 8'h1d : 8'h00);
      end
      return product;
    endfunction

    static function bit [7:0] get_byte(flit_t f, int index);
      return f[8*index+:8];
    endfunction

    static function bit [63:0] crc64(flit_t f, int bytes);
      bit [63:0] crc = `RGL_CRC_INIT;
      for (int i = 0; i < bytes; i++) begin
        for (int b = 7; b >= 0; b--) begin
          bit feedback = crc[63] ^ f[8*i+b];
          crc = {crc[62:0], 1'b0} ^ (feedback ? `RGL_CRC_POLY : 64'd0);
        end
      end
      return crc;
    endfunction

    static function bit [63:0] crc_field(flit_t f);
      bit [63:0] value;
      for (int i = 0; i < 8; i++) value[63-8*i-:8] = get_byte(f, `RGL_CRC_BYTE + i);
      return value;
    endfunction

    static function int symbols(int interleave);
      return (`RGL_FLIT_BYTES - interleave + Interleaves - 1) / Interleaves;
    endfunction

    // Correct one symbol per interleave, then check the CRC.
    static function void decode(input flit_t received, output flit_t fixed, output bit good,
                                output bit corrected);
      bit bad = 0;
      fixed = received;
      corrected = 0;
      for (int j = 0; j < Interleaves; j++) begin
        int n = symbols(j);
        bit [7:0] s0 = 0;
        bit [7:0] s1 = 0;
        bit [7:0] probe;
        int degree = -1;
        for (int s = 0; s < n; s++) begin
          bit [7:0] c = get_byte(received, j + Interleaves * s);
          s0 ^= c;
          s1 = gf_mul(s1, 8'h02) ^ c;
        end
        if (s0 == 0 && s1 == 0) continue;
        if (s0 == 0 || s1 == 0) begin
          bad = 1;
          continue;
        end
        probe = s0;
        for (int k = 0; k < 255; k++) begin
          if (probe == s1) begin
            degree = k;
            break;
          end
          probe = gf_mul(probe, 8'h02);
        end
        if (degree < 0 || degree >= n) begin
          bad = 1;
          continue;
        end
        fixed[8*(j+Interleaves*(n-1-degree))+:8] ^= s0;
        corrected = 1;
      end
      good = !bad && crc64(fixed, `RGL_CRC_MSG_BYTES) == crc_field(fixed);
      // a reserved used-word count makes the flit bad
      if (get_byte(fixed, `RGL_LP_BYTE) % 64 inside {[60 : 62]}) good = 0;
      corrected &= good;
    endfunction

  endclass

  // RESULT COUNTS
  class scoreboard;
    int checks;
    int errors;
    string name;

    function new(string name);
      this.name = name;
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= 20) $error("%s: %s", name, what);
      end
    endfunction
  endclass

  // VECTORS
  class vector_set;
    flit_t tx_flit[$];
    bit [63:0] tx_crc[$];
    bit [47:0] tx_parity[$];
    flit_t rx_flit[$];
    flit_t rx_expect[$];
    bit [7:0] rx_flags[$];
  endclass

  // TRANSMIT TEST
  class tx_share;
    int index;
    int share;
    int shares;
    int width;
    bit last;
    bit lp_share;  // beat holds the first link payload byte
    bit resend;
    bit [`RGL_LINK_W-1:0] link_state;
    bit payload;
    flit_t expected;
    bit [63:0] pay_crc;
    bit [47:0] pay_parity;
    bit [`RGL_PAY_BITS-1:0] pk_words;
    bit [`RGL_COUNT_W-1:0] pk_count;
    bit [`RGL_PAY_BITS-1:0] rp_words;
    bit [`RGL_COUNT_W-1:0] rp_count;
    bit [63:0] rp_crc;
    bit [47:0] rp_parity;
    bit [`RGL_SEQ_W-1:0] rp_seq;
    bit [`RGL_SEQ_W-1:0] ack_seq;
    bit [2:0] msg_valid;  // sq, wc, fc
    bit [`RGL_MSG_W-1:0] msg[3];
    bit [2:0] expect_taken;
  endclass

  class tx_test;
    virtual fec_tx_if vif;
    vector_set vectors;
    scoreboard score;
    int lanes;
    tx_share plan[$];
    int flits;
    int resends;
    int shares_checked;

    function new(virtual fec_tx_if vif, vector_set vectors, int lanes);
      this.vif = vif;
      this.vectors = vectors;
      this.lanes = lanes;
      score = new("tx_protect");
    endfunction

    static function bit [`RGL_PAY_BITS-1:0] random_words();
      bit [`RGL_PAY_BITS-1:0] words;
      for (int i = 0; i < `RGL_PAY_BITS / 32; i++) words[32*i+:32] = $urandom;
      return words;
    endfunction

    static function bit [`RGL_MSG_W-1:0] random_msg();
      return `RGL_MSG_W'($urandom);
    endfunction

    static function bit is_link_init(bit [`RGL_MSG_W-1:0] m);
      return m[`RGL_MSG_KIND] == `RGL_KIND_CTRL && m[`RGL_MSG_SUB] == `RGL_SUB_INIT;
    endfunction

    // Message sources for the last share: the winner carries the vector's message, sources
    // above it are idle and sources below it may hold other messages. A link init from flow
    // control goes first in any state, so the sources above it may then hold messages too.
    function void plan_messages(tx_share item, bit [`RGL_MSG_W-1:0] message);
      int winner;
      for (int s = 0; s < 3; s++) begin
        item.msg_valid[s] = 1'($urandom_range(0, 1));
        item.msg[s] = random_msg();
      end
      item.expect_taken = 3'b000;
      if (!item.lp_share) return;
      if (item.link_state != `RGL_LINK_ACTIVE) begin
        winner = 2;
        if (message == 0 && $urandom_range(0, 1) == 1) winner = -1;
      end else begin
        winner = $urandom_range(0, 2);
        if (message == 0 && $urandom_range(0, 2) == 0) winner = 3;
        for (int s = 0; s < 3; s++)
        if (s < winner && !(winner == 2 && is_link_init(message))) item.msg_valid[s] = 0;
        if (winner < 2 && is_link_init(item.msg[2])) item.msg[2][`RGL_MSG_SUB] = `RGL_SUB_NONE;
      end
      if (winner == -1) item.msg_valid[2] = 0;
      if (winner >= 0 && winner < 3) begin
        item.msg_valid[winner] = 1;
        item.msg[winner] = message;
        item.expect_taken[winner] = 1;
      end
    endfunction

    function void build();
      int n = vectors.tx_flit.size();
      for (int index = 0; index < n; index++) begin
        flit_t f = vectors.tx_flit[index];
        bit [`RGL_LP_W-1:0] lp = f[8*`RGL_LP_BYTE+:`RGL_LP_W];
        bit [`RGL_COUNT_W-1:0] count = lp[`RGL_LP_COUNT];
        int width = lanes >> $urandom_range(0, 3);
        int shares;
        bit init = count == `RGL_COUNT_INIT;
        bit payload = !init && count != `RGL_COUNT_NOP;
        bit resend = payload && $urandom_range(0, 9) < 4;
        bit [`RGL_LINK_W-1:0] state = init ? `RGL_LINK_W'($urandom_range(0, 1)) : `RGL_LINK_ACTIVE;
        bit init_payload = 1'($urandom_range(0, 1));
        bit [`RGL_PAY_BITS-1:0] row_words = random_words();
        bit [`RGL_COUNT_W-1:0] row_count = `RGL_COUNT_W'($urandom);
        bit [63:0] row_crc = {$urandom, $urandom};
        bit [47:0] row_parity = 48'({$urandom, $urandom});
        bit [`RGL_SEQ_W-1:0] seq = payload ? lp[`RGL_LP_SEQ] : `RGL_SEQ_W'($urandom);
        bit [`RGL_SEQ_W-1:0] ack = state == `RGL_LINK_ACTIVE ? lp[`RGL_LP_ACK] : `RGL_SEQ_W'($urandom);
        if (width == 0) width = 1;
        shares = 16 / width;
        flits++;
        if (resend) begin
          resends++;
          row_words = f[`RGL_PAY_BITS-1:0];
          row_count = count;
          row_crc = vectors.tx_crc[index];
          row_parity = vectors.tx_parity[index];
        end
        for (int k = 0; k < shares; k++) begin
          tx_share item = new();
          int placed = 4 * width * (k + 1);
          if (placed > `RGL_PAY_WORDS) placed = `RGL_PAY_WORDS;
          item.index = index;
          item.share = k;
          item.shares = shares;
          item.width = width;
          item.last = k == shares - 1;
          item.lp_share = k == `RGL_LP_BYTE / (16 * width);
          item.resend = resend;
          item.link_state = state;
          item.payload = init ? init_payload : payload;
          item.expected = f;
          item.pay_crc = vectors.tx_crc[index];
          item.pay_parity = vectors.tx_parity[index];
          if (resend) begin
            item.pk_words = random_words();
            item.pk_count = `RGL_COUNT_NOP;
          end else begin
            item.pk_words = f[`RGL_PAY_BITS-1:0] & ({`RGL_PAY_BITS{1'b1}} >> (32 * (`RGL_PAY_WORDS - placed)));
            item.pk_count = int'(count) < placed ? count : `RGL_COUNT_W'(placed);
            if (item.last) item.pk_count = count;
          end
          item.rp_words = row_words;
          item.rp_count = row_count;
          item.rp_crc = row_crc;
          item.rp_parity = row_parity;
          item.rp_seq = seq;
          item.ack_seq = ack;
          if (k > `RGL_LP_BYTE / (16 * width)) begin
            // the link payload was sent in an earlier beat, so these must be ignored now
            item.link_state = `RGL_LINK_W'($urandom_range(0, 2));
            item.payload = 1'($urandom_range(0, 1));
            item.rp_seq = `RGL_SEQ_W'($urandom);
            item.ack_seq = `RGL_SEQ_W'($urandom);
          end
          plan_messages(item, lp[`RGL_LP_MSG]);
          plan.push_back(item);
        end
      end
    endfunction

    task automatic drive_idle_t2();
      vif.pk_share_valid <= 1'b0;
      vif.pk_flit_done <= 1'($urandom_range(0, 1));
      vif.pk_share <= 4'($urandom);
      vif.pk_flit_words <= random_words();
      vif.pk_flit_count <= `RGL_COUNT_W'($urandom);
    endtask

    task automatic drive_idle_t3();
      vif.rp_valid <= 1'b0;
      vif.rp_resend <= 1'($urandom_range(0, 1));
      vif.rp_payload <= 1'($urandom_range(0, 1));
      vif.rp_share <= 4'($urandom);
      vif.sq_msg_valid <= 1'($urandom_range(0, 1));
      vif.wc_msg_valid <= 1'($urandom_range(0, 1));
      vif.fc_msg_valid <= 1'($urandom_range(0, 1));
    endtask

    task automatic drive(tx_share t2, tx_share t3);
      if (t2 == null) drive_idle_t2();
      else begin
        vif.pk_share_valid <= 1'b1;
        vif.pk_share <= 4'(t2.share);
        vif.pk_flit_done <= t2.last;
        vif.pk_flit_words <= t2.pk_words;
        vif.pk_flit_count <= t2.pk_count;
      end
      if (t3 == null) drive_idle_t3();
      else begin
        vif.link_state <= t3.link_state;
        vif.rp_valid <= 1'b1;
        vif.rp_share <= 4'(t3.share);
        vif.rp_resend <= t3.resend;
        vif.rp_payload <= t3.payload;
        vif.rp_seq <= t3.rp_seq;
        vif.rp_words <= t3.rp_words;
        vif.rp_count <= t3.rp_count;
        vif.rp_crc <= t3.rp_crc;
        vif.rp_parity <= t3.rp_parity;
        vif.ack_seq <= t3.ack_seq;
        vif.sq_msg_valid <= t3.msg_valid[0];
        vif.sq_msg <= t3.msg[0];
        vif.wc_msg_valid <= t3.msg_valid[1];
        vif.wc_msg <= t3.msg[1];
        vif.fc_msg_valid <= t3.msg_valid[2];
        vif.fc_msg <= t3.msg[2];
      end
    endtask

    function void check_t2(tx_share t2);
      if (t2 == null || t2.resend || !t2.last) return;
      score.check(vif.pay_crc === t2.pay_crc, $sformatf(
                  "flit %0d payload CRC term %h, expected %h", t2.index, vif.pay_crc, t2.pay_crc));
      score.check(
          vif.pay_parity === t2.pay_parity, $sformatf(
          "flit %0d payload parity term %h, expected %h", t2.index, vif.pay_parity, t2.pay_parity));
    endfunction

    function void check_t3(tx_share t3);
      bit [2:0] taken = {vif.fc_msg_taken, vif.wc_msg_taken, vif.sq_msg_taken};
      bit active;
      if (t3 == null) begin
        score.check(vif.flit_valid === 1'b0, "flit valid in an idle cycle");
        score.check(taken === 3'b000, "message taken in an idle cycle");
        score.check({vif.ev_tx_flit, vif.ev_tx_nop} === 2'b00, "event in an idle cycle");
        return;
      end
      active = t3.link_state == `RGL_LINK_ACTIVE;
      shares_checked++;
      score.check(vif.flit_valid === 1'b1 && vif.share === 4'(t3.share), $sformatf(
                  "flit %0d share %0d framing", t3.index, t3.share));
      if (t3.last) begin
        for (int i = 0; i < `RGL_FLIT_BYTES; i++)
        score.check(vif.flit[8*i+:8] === t3.expected[8*i+:8], $sformatf(
                    "flit %0d byte %0d is %h, expected %h (width x%0d, resend %0d)",
                    t3.index,
                    i,
                    vif.flit[8*i+:8],
                    t3.expected[8*i+:8],
                    t3.width,
                    t3.resend
                    ));
      end else begin
        for (int i = 16 * t3.width * t3.share; i < 16 * t3.width * (t3.share + 1); i++)
        score.check(vif.flit[8*i+:8] === t3.expected[8*i+:8], $sformatf(
                    "flit %0d share %0d byte %0d is %h, expected %h",
                    t3.index,
                    t3.share,
                    i,
                    vif.flit[8*i+:8],
                    t3.expected[8*i+:8]
                    ));
      end
      score.check(
          taken === t3.expect_taken, $sformatf(
          "flit %0d share %0d taken %b, expected %b", t3.index, t3.share, taken, t3.expect_taken));
      score.check(vif.ev_tx_flit === (t3.lp_share && active && t3.payload), $sformatf(
                  "flit %0d share %0d flit event", t3.index, t3.share));
      score.check(vif.ev_tx_nop === (t3.lp_share && active && !t3.payload), $sformatf(
                  "flit %0d share %0d NOP event", t3.index, t3.share));
    endfunction

    task automatic run();
      tx_share t2 = null;
      tx_share t3 = null;
      build();
      while (plan.size() > 0 || t2 != null || t3 != null) begin
        @(posedge vif.clk);
        t3 = t2;
        t2 = null;
        if (plan.size() > 0 && $urandom_range(0, 9) != 0) t2 = plan.pop_front();
        drive(t2, t3);
        @(negedge vif.clk);
        check_t2(t2);
        check_t3(t3);
      end
      @(posedge vif.clk);
      drive(null, null);
      $display("tx_protect x%0d: %0d flits (%0d resent), %0d shares, %0d checks, %0d errors",
               lanes, flits, resends, shares_checked, score.checks, score.errors);
    endtask
  endclass

  // RECEIVE TEST
  class rx_case;
    flit_t received;
    flit_t expected;
    bit good;
    bit corrected;
    string origin;
  endclass

  class rx_test;
    virtual fec_rx_if vif;
    vector_set vectors;
    scoreboard score;
    rx_case pending[$];
    rx_case stage_r2;
    rx_case stage_r3;
    rx_case stage_r4;
    rx_case driven;
    int cases;
    int goods;
    int bads;
    int fixes;
    int model_checks;

    function new(virtual fec_rx_if vif, vector_set vectors);
      this.vif = vif;
      this.vectors = vectors;
      score = new("rx_fec");
    endfunction

    function void add(flit_t received, flit_t expected, bit good, bit corrected, string origin);
      rx_case c = new();
      c.received = received;
      c.expected = expected;
      c.good = good;
      c.corrected = corrected;
      c.origin = origin;
      pending.push_back(c);
    endfunction

    // Cases from the generated vectors, with the model checked against the generator.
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
        add(vectors.rx_flit[i], vectors.rx_expect[i], vectors.rx_flags[i][0],
            vectors.rx_flags[i][1], $sformatf("vector %0d kind %0d", i, vectors.rx_flags[i][7:4]));
      end
    endfunction

    // Errors injected here on clean flits. A pattern of at most one byte per interleave
    // must come back whole; anything else is judged by the model.
    function void add_random(int count);
      int n = vectors.tx_flit.size();
      for (int i = 0; i < count; i++) begin
        flit_t clean = vectors.tx_flit[$urandom_range(0, n-1)];
        flit_t received = clean;
        flit_t fixed;
        bit good;
        bit corrected;
        bit must_fix = 1;
        int pattern = $urandom_range(0, 8);
        case (pattern)
          0: ;
          1, 2: begin
            for (int j = 0; j < Interleaves; j++) begin
              if ($urandom_range(0, 2) != 0) begin
                int s = $urandom_range(0, fec_model::symbols(j) - 1);
                received[8*(j+Interleaves*s)+:8] ^= 8'($urandom_range(1, 255));
              end
            end
          end
          3: begin
            int start = $urandom_range(0, `RGL_FLIT_BYTES - 3);
            int length = $urandom_range(1, 3);
            for (int b = start; b < start + length; b++)
            received[8*b+:8] ^= 8'($urandom_range(1, 255));
          end
          4: begin
            int errors = $urandom_range(1, 3);
            for (int e = 0; e < errors; e++) begin
              int position = $urandom_range(0, `RGL_FLIT_BITS - 1);
              received[position] = !received[position];
            end
            must_fix = 0;
          end
          5: begin
            int errors = $urandom_range(2, 6);
            for (int e = 0; e < errors; e++) begin
              int position = $urandom_range(0, `RGL_FLIT_BYTES - 1);
              received[8*position+:8] = received[8*position+:8] ^ 8'($urandom);
            end
            must_fix = 0;
          end
          6: begin
            int lane = $urandom_range(0, 15);
            for (int b = lane; b < `RGL_FLIT_BYTES; b += 16) received[8*b+:8] = 8'h00;
            must_fix = 0;
          end
          7: begin
            int errors = $urandom_range(1, 6);
            for (int e = 0; e < errors; e++) begin
              int position = $urandom_range(`RGL_CRC_BYTE, `RGL_FLIT_BYTES - 1);
              received[8*position+:8] = received[8*position+:8] ^ 8'($urandom);
            end
            must_fix = 0;
          end
          default: begin
            int j = $urandom_range(0, Interleaves - 1);
            int s0 = $urandom_range(0, fec_model::symbols(j) - 1);
            int s1 = (s0 + $urandom_range(1, fec_model::symbols(j) - 1)) % fec_model::symbols(j);
            received[8*(j+Interleaves*s0)+:8] ^= 8'($urandom_range(1, 255));
            received[8*(j+Interleaves*s1)+:8] ^= 8'($urandom_range(1, 255));
            must_fix = 0;
          end
        endcase
        fec_model::decode(received, fixed, good, corrected);
        if (must_fix) begin
          model_checks++;
          score.check(good && fixed == clean && corrected == (received != clean), $sformatf(
                      "model fails a correctable pattern %0d", pattern));
        end
        add(received, fixed, good, corrected, $sformatf("random %0d pattern %0d", i, pattern));
      end
    endfunction

    function void check_outputs();
      if (stage_r2 == null) score.check(vif.flit_valid === 1'b0, "payload valid without a flit");
      else begin
        score.check(vif.flit_valid === 1'b1, $sformatf("%s: payload not valid", stage_r2.origin));
        if (stage_r2.good) begin
          score.check(vif.flit_words === stage_r2.expected[`RGL_PAY_BITS-1:0], $sformatf(
                      "%s: corrected payload wrong", stage_r2.origin));
          score.check(vif.flit_count === stage_r2.expected[8*`RGL_LP_BYTE+:`RGL_COUNT_W], $sformatf(
                      "%s: used-word count wrong", stage_r2.origin));
        end
      end
      if (stage_r4 == null) begin
        score.check(vif.lp_valid === 1'b0, "result without a flit");
        score.check({vif.good, vif.ev_bad, vif.ev_corrected} === 3'b000,
                    "good, bad or corrected without a flit");
      end else begin
        score.check(vif.lp_valid === 1'b1, $sformatf("%s: no result", stage_r4.origin));
        score.check(vif.good === stage_r4.good, $sformatf(
                    "%s: good %b, expected %b", stage_r4.origin, vif.good, stage_r4.good));
        score.check(vif.ev_bad === !stage_r4.good, $sformatf(
                    "%s: bad event %b", stage_r4.origin, vif.ev_bad));
        score.check(vif.ev_corrected === stage_r4.corrected, $sformatf(
                    "%s: corrected event %b, expected %b",
                    stage_r4.origin,
                    vif.ev_corrected,
                    stage_r4.corrected
                    ));
        if (stage_r4.good)
          score.check(vif.lp === stage_r4.expected[8*`RGL_LP_BYTE+:`RGL_LP_W], $sformatf(
                      "%s: link payload %h, expected %h",
                      stage_r4.origin,
                      vif.lp,
                      stage_r4.expected[8*`RGL_LP_BYTE+:`RGL_LP_W]
                      ));
        if (stage_r4.good) goods++;
        else bads++;
        if (stage_r4.corrected) fixes++;
      end
    endfunction

    // One cycle: the model pipeline follows the edge, then the next flit goes in.
    task automatic step(bit reset_pulse, bit allow_gap);
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        stage_r2 = null;
        stage_r3 = null;
        stage_r4 = null;
      end else begin
        stage_r4 = stage_r3;
        stage_r3 = stage_r2;
        stage_r2 = driven;
      end
      driven = null;
      vif.rst_n <= !reset_pulse;
      if (!reset_pulse && pending.size() > 0 && !(allow_gap && $urandom_range(0, 5) == 0)) begin
        driven = pending.pop_front();
        cases++;
      end
      vif.rx_flit_valid <= driven != null;
      vif.rx_flit <= driven != null ? driven.received : flit_t'({$urandom, $urandom, $urandom, $urandom});
      vif.link_reset <= $urandom_range(0, 31) == 0;
      @(negedge vif.clk);
      if (vif.rst_n) check_outputs();
    endtask

    task automatic run(int random_count);
      add_vectors();
      add_random(random_count);
      while (pending.size() > 0) begin
        // a reset now and then in mid-traffic drops the flits in flight
        step($urandom_range(0, 299) == 0, 1);
      end
      repeat (4) step(0, 0);
      $display(
          "rx_fec: %0d flits (%0d good, %0d corrected, %0d bad), %0d model checks, %0d checks, %0d errors",
          cases, goods, fixes, bads, model_checks, score.checks, score.errors);
    endtask
  endclass

endpackage
