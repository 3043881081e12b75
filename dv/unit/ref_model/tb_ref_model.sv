// The reference model against an exhaustive search over the serialization orders of short histories of one
// line, and on long histories whose reads follow one order drawn inside the windows.
module tb_ref_model;
  import tb_env_pkg::*;

  localparam bit [33:0] LINE = 34'h10;

  // an image with its poison flag, as the search tracks it
  typedef struct packed {
    bit         bad;
    bit [511:0] data;
  } tb_search_image_t;

  // a fault poisons the line after the handshakes of its cycle, within the model's window of one cycle
  class tb_access;
    bit         is_write;
    bit         is_fault;
    int         open_cycle;
    int         close_cycle;
    int         open_half;
    int         close_half;
    real        point;
    bit [511:0] data;
    bit [63:0]  strb;
    tb_search_image_t returned;
    tb_line_rec write_rec;
    tb_read_rec read_rec;
  endclass

  tb_access history[$];
  bit [511:0] initial_image;
  bit visited[string];
  int alphabet;

  function automatic bit [511:0] random_image();
    bit [511:0] d;
    for (int b = 0; b < 64; b++) d[8*b+:8] = 8'($urandom_range(alphabet - 1));
    return d;
  endfunction

  // a partial write over a poisoned line leaves it poisoned, a full write clears the poison
  function automatic tb_search_image_t apply_write(tb_search_image_t image, tb_access a);
    if (a.is_fault || (image.bad && !(&a.strb))) return {1'b1, 512'd0};
    image.bad = 0;
    for (int b = 0; b < 64; b++) if (a.strb[b]) image.data[8*b+:8] = a.data[8*b+:8];
    return image;
  endfunction

  // an access may come next once every access whose window closed before its own opened is placed
  function automatic bit allowed(int placed, tb_search_image_t image);
    string key = $sformatf("%0h:%0h", placed, image);
    if (placed == (1 << history.size()) - 1) return 1;
    if (visited.exists(key)) return 0;
    visited[key] = 1;
    foreach (history[x]) begin
      bit ready = !placed[x];
      foreach (history[y]) if (!placed[y] && y != x && history[y].close_half <= history[x].open_half) ready = 0;
      if (!ready) continue;
      if (history[x].is_write) begin
        if (allowed(placed | (1 << x), apply_write(image, history[x]))) return 1;
      end else if (history[x].returned == image) begin
        if (allowed(placed | (1 << x), image)) return 1;
      end
    end
    return 0;
  endfunction

  function automatic tb_access new_access(bit is_write, int open_cycle, int length, int span);
    tb_access a = new();
    a.is_write = is_write;
    a.open_cycle = open_cycle;
    a.close_cycle = open_cycle + length;
    a.point = a.open_cycle + length * (0.001 + 0.998 * real'($urandom_range(999999)) / 1000000.0);
    a.open_half = 2 * a.open_cycle;
    a.close_half = 2 * a.close_cycle;
    if (is_write) begin
      int low = $urandom_range(64 - span);
      a.data = random_image();
      a.strb = ($urandom_range(9) == 0) ? '1 : ({$urandom(), $urandom()} & lanes_mask(low, low + span - 1));
      if (a.strb == '0) a.strb[low] = 1'b1;
    end
    return a;
  endfunction

  function automatic tb_access new_fault(int cycle);
    tb_access a = new();
    a.is_write = 1;
    a.is_fault = 1;
    a.open_cycle = cycle;
    a.close_cycle = cycle;
    a.open_half = 2 * cycle + 1;
    a.close_half = 2 * cycle + 3;
    a.point = cycle + 0.501 + 0.998 * real'($urandom_range(999999)) / 1000000.0;
    return a;
  endfunction

  // returned data of every read from the order of the points
  function automatic void order_reads(output tb_search_image_t images[$]);
    tb_access sorted[$] = history;
    tb_search_image_t image = {1'b0, initial_image};
    sorted.sort() with (item.point);
    images.delete();
    images.push_back(image);
    foreach (sorted[i])
      if (sorted[i].is_write) begin
        image = apply_write(image, sorted[i]);
        images.push_back(image);
      end else begin
        sorted[i].returned = image;
      end
  endfunction

  // handshakes at the rising edge, the model at the falling edge, as in the top-level testbench
  task automatic replay(tb_ref_model model, int last_cycle);
    model.preload(LINE, initial_image);
    for (int c = int'(tb_cycle()); c <= last_cycle + 2; c++) begin
      foreach (history[i]) begin
        if (history[i].close_cycle != c || history[i].is_fault) continue;
        if (history[i].is_write) model.write_close(history[i].write_rec, c);
        else if (history[i].returned.bad) model.read_close(history[i].read_rec, c, '0, RESP_SLVERR, 1'b1);
        else model.read_close(history[i].read_rec, c, history[i].returned.data, RESP_OKAY, 1'b0);
      end
      foreach (history[i]) begin
        if (history[i].open_cycle != c) continue;
        if (history[i].is_fault) model.add_fault(LINE, c);
        else if (history[i].is_write)
          history[i].write_rec = model.write_open(LINE, history[i].data, history[i].strb, c);
        else history[i].read_rec = model.read_open(LINE, c, $sformatf("read %0d", i));
      end
      #(CLK_PERIOD_PS / 2);
      model.flush(2 * tb_cycle());
      #(CLK_PERIOD_PS - CLK_PERIOD_PS / 2);
    end
  endtask

  // short histories with small byte alphabets, so that different orders can give equal bytes
  task automatic short_histories(int trials, output int legal, output int illegal, output int poisoned);
    legal = 0;
    illegal = 0;
    poisoned = 0;
    for (int t = 0; t < trials; t++) begin
      tb_ref_model model = new();
      tb_search_image_t images[$];
      int accesses = $urandom_range(6, 10);
      int span = (t % 3 == 0) ? 4 : (t % 3 == 1) ? 16 : 64;
      int base = int'(tb_cycle()) + 2;
      int last = base;
      int disturb = $urandom_range(3);
      bit verdict;
      alphabet = (t % 4 == 0) ? 256 : $urandom_range(2, 4);
      model.stop_on_mismatch = 0;
      history.delete();
      visited.delete();
      initial_image = random_image();
      for (int i = 0; i < accesses; i++) begin
        int start = base + $urandom_range(3 * accesses);
        tb_access a = (t % 5 == 4 && i % 4 == 0) ? new_fault(start) :
            new_access($urandom_range(99) < 55, start, $urandom_range(1, 9), span);
        if (a.close_cycle > last) last = a.close_cycle;
        history.push_back(a);
      end
      order_reads(images);

      // a disturbed read returns a changed byte, the image at another point, or a mix of two images
      foreach (history[i])
        if (!history[i].is_write && $urandom_range(99) < 15) begin
          tb_search_image_t other = images[$urandom_range(images.size() - 1)];
          int lane = $urandom_range(63);
          case (disturb)
            0: if (!history[i].returned.bad) history[i].returned.data[8*lane+:8] = 8'($urandom_range(alphabet - 1));
            1: history[i].returned = other;
            2: if (!history[i].returned.bad && !other.bad)
              for (int b = 0; b < 64; b++)
                if ($urandom_range(1) == 1) history[i].returned.data[8*b+:8] = other.data[8*b+:8];
            default: ;
          endcase
        end
      foreach (history[i]) if (!history[i].is_write && history[i].returned.bad) poisoned++;
      verdict = allowed(0, {1'b0, initial_image});
      replay(model, last);
      if (verdict) legal++;
      else illegal++;
      if (verdict != (model.mismatches == 0)) begin
        foreach (history[i])
          $display("  %s window %0d to %0d, point %0.2f, strobes %016h, data %032h, returned %0d %032h",
                   history[i].is_fault ? "fault" : history[i].is_write ? "write" : "read",
                   history[i].open_cycle - base, history[i].close_cycle - base, history[i].point - base,
                   history[i].strb, history[i].data[127:0], history[i].returned.bad, history[i].returned.data[127:0]);
        tb_fail("reference model", $sformatf("trial %0d %s by the exhaustive search", t, verdict ? "allowed" : "refused"),
                $sformatf("%0d reads refused by the model", model.mismatches));
      end
    end
  endtask

  // a long history with at most three writes and four reads in flight, every read from one legal order
  task automatic long_history(int cycles, int read_permille, output int reads, output int peak);
    tb_ref_model model = new();
    tb_search_image_t images[$];
    int last = 0;
    int base = int'(tb_cycle()) + 2;
    alphabet = 256;
    history.delete();
    initial_image = random_image();
    for (int c = base; c < base + cycles; c++) begin
      int writes = 0;
      int open_reads = 0;
      foreach (history[i])
        if (history[i].open_cycle <= c && history[i].close_cycle >= c) begin
          if (history[i].is_write) writes++;
          else open_reads++;
        end
      if (writes < 3 && $urandom_range(99) < 20) history.push_back(new_access(1'b1, c, $urandom_range(1, 40), 16));
      if (open_reads < 4 && $urandom_range(999) < read_permille)
        history.push_back(new_access(1'b0, c, $urandom_range(1, 40), 16));
    end
    foreach (history[i]) if (history[i].close_cycle > last) last = history[i].close_cycle;
    order_reads(images);
    replay(model, last);
    reads = 0;
    foreach (history[i]) if (!history[i].is_write) reads++;
    peak = model.peak_configs;
  endtask

  // a preload and a fault in one cycle, as the top-level tests corrupt a line: a read answered in that
  // cycle sees neither, and a read opened two cycles later sees the fault over the preloaded data
  task automatic preload_then_fault(bit late, int kind, output bit refused);
    tb_ref_model model = new();
    tb_read_rec r;
    bit [511:0] old_data, new_data;
    int first = int'(tb_cycle()) + 1;
    int fault = first + 5;
    int open_cycle = late ? fault + 2 : first + 2;
    int close_cycle = late ? fault + 5 : fault;
    alphabet = 256;
    old_data = random_image();
    new_data = ~old_data;
    model.stop_on_mismatch = 0;
    for (int c = int'(tb_cycle()); c <= close_cycle + 2; c++) begin
      if (c == close_cycle)
        case (kind)
          0: model.read_close(r, c, old_data, RESP_OKAY, 1'b0);
          1: model.read_close(r, c, new_data, RESP_OKAY, 1'b0);
          default: model.read_close(r, c, '0, RESP_SLVERR, 1'b1);
        endcase
      if (c == open_cycle) r = model.read_open(LINE, c, "read");
      if (c == first) model.preload(LINE, old_data);
      if (c == fault) begin
        model.preload(LINE, new_data);
        model.add_fault(LINE, c);
      end
      #(CLK_PERIOD_PS / 2);
      model.flush(2 * tb_cycle());
      #(CLK_PERIOD_PS - CLK_PERIOD_PS / 2);
    end
    refused = model.mismatches != 0;
  endtask

  initial run();

  task automatic run();
    int unsigned seed;
    int legal, illegal, poisoned, reads, peak;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    tb_seed = seed;
    tb_test_name = "ref_model";
    #(CLK_PERIOD_PS);
    for (int late = 0; late < 2; late++)
      for (int kind = 0; kind < 3; kind++) begin
        string seen[3] = '{"the data before the preload", "the preloaded data", "poison"};
        string read_text = late ? "opened two cycles after the fault" : "answered in the fault's cycle";
        string expected_text, refused_text;
        bit refused;
        bit expected = !(late ? kind == 2 : kind == 0);
        preload_then_fault(late, kind, refused);
        expected_text = expected ? "refused" : "allowed";
        refused_text = refused ? "refused" : "allowed";
        if (refused != expected)
          tb_fail("reference model", $sformatf("a read %s with %s %s", read_text, seen[kind], expected_text),
                  refused_text);
      end
    short_histories(400, legal, illegal, poisoned);
    $display("METRIC ref_model short histories %0d allowed and %0d refused, %0d poisoned reads, model agrees on all",
             legal, illegal, poisoned);
    if (legal == 0 || illegal == 0 || poisoned == 0)
      tb_fail("ref_model histories", "allowed and refused histories and poisoned reads",
              $sformatf("%0d, %0d and %0d", legal, illegal, poisoned));
    long_history(6000, 200, reads, peak);
    $display("METRIC ref_model long history %0d reads, peak %0d states", reads, peak);
    long_history(6000, 20, reads, peak);
    $display("METRIC ref_model long history with few reads %0d reads, peak %0d states", reads, peak);
    $display("TEST PASSED");
    $finish;
  endtask
endmodule
