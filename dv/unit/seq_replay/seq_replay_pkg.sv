// Classes of the replay and sequencer unit test.

package seq_replay_pkg;

  `include "rgl_defs.vh"

  typedef logic [`RGL_PAY_BITS-1:0] words_t;

  // One flit on the wire: the payload part and the link payload.
  class flit_c;
    words_t words;
    logic [`RGL_COUNT_W-1:0] count;
    logic [`RGL_LP_W-1:0] lp;
    bit good;
    longint unsigned due;  // cycle of arrival
  endclass

  // A channel with fixed delay, loss and corruption, in percent per flit.
  class channel_c;
    flit_c queue[$];
    int unsigned delay;
    int unsigned loss_pct;
    int unsigned bad_pct;
    int unsigned drop_next;  // flits still to lose, whatever the loss rate
    int unsigned sent;
    int unsigned lost;
    int unsigned bad;

    function new(int unsigned delay);
      this.delay = delay;
    endfunction

    function void push(flit_c f, longint unsigned now);
      int unsigned roll = $urandom_range(99);
      sent++;
      if (drop_next != 0 && f.lp[`RGL_LP_COUNT] != `RGL_COUNT_NOP) begin
        drop_next--;
        lost++;
        return;
      end
      if (roll < loss_pct) begin
        lost++;
        return;
      end
      f.good = 1'b1;
      if ($urandom_range(99) < bad_pct) begin
        f.good = 1'b0;
        bad++;
      end
      f.due = now + delay;
      queue.push_back(f);
    endfunction

    function flit_c pop(longint unsigned now);
      if (queue.size() != 0 && queue[0].due <= now) return queue.pop_front();
      return null;
    endfunction

    function void flush();
      lost += queue.size();
      queue.delete();
    endfunction
  endclass

  // Reference: every new payload flit written at the sender, in order. The
  // receiver must deliver exactly this stream, once each and in order.
  class scoreboard_c;
    words_t expect_words[$];
    logic [`RGL_COUNT_W-1:0] expect_count[$];
    int unsigned written;
    int unsigned delivered;
    int unsigned errors;
    int unsigned dropped;

    function void written_flit(words_t words, logic [`RGL_COUNT_W-1:0] count);
      expect_words.push_back(words);
      expect_count.push_back(count);
      written++;
    endfunction

    function void delivered_flit(words_t words, logic [`RGL_COUNT_W-1:0] count);
      if (expect_words.size() == 0) begin
        errors++;
        $error("delivery %0d with nothing outstanding", delivered);
        return;
      end
      if (words !== expect_words[0] || count !== expect_count[0]) begin
        errors++;
        $error(
            "delivery %0d differs from the flit written at the sender: word 0 %h count %0d, expected %h count %0d",
            delivered, words[31:0], count, expect_words[0][31:0], expect_count[0]);
      end
      void'(expect_words.pop_front());
      void'(expect_count.pop_front());
      delivered++;
    endfunction

    // a link down discards everything not yet delivered
    function void restart();
      dropped += expect_words.size();
      expect_words.delete();
      expect_count.delete();
    endfunction

    function int unsigned outstanding();
      return expect_words.size();
    endfunction
  endclass

endpackage
