// Reference model against hand-made output streams, each fault caught once.
module tb_model_check;
  import tb_top_pkg::*;

  int failures = 0;

  function automatic tb_expect make_expect(int ch, longint unsigned seq, int lens[$]);
    tb_expect e = new();
    e.session = 0;
    e.nmsg = lens.size();
    foreach (lens[m]) begin
      e.len.push_back(lens[m]);
      e.first_beat.push_back(e.beats.size());
      for (int b = 0; b < (lens[m] + 15) / 16; b++) begin
        logic [127:0] beat = '0;
        for (int i = 0; i < 16; i++) beat[8*i+:8] = 8'(ch * 7 + seq * 13 + m * 5 + b * 16 + i);
        e.beats.push_back(beat);
      end
    end
    return e;
  endfunction

  function automatic tb_frame add_copy(tb_model md, int ch, longint unsigned seq, int line,
                                       longint unsigned t_first, int cls = ClsGood);
    tb_frame f = new();
    f.ch = ch;
    f.seq = seq;
    f.line = line;
    f.cls = cls;
    f.lerr = -1;
    f.nbytes = 128;
    f.t_first = t_first;
    f.t_last = t_first + 8;
    f.live = 1;
    md.copy_accepted(f);
    return f;
  endfunction

  function automatic void publish(tb_model md, int ch, longint unsigned seq, int lens[$]);
    tb_info inf = md.get(ch, seq);
    inf.exp = make_expect(ch, seq, lens);
  endfunction

  function automatic logic [152:0] user(int kind, int line, int ch, longint unsigned seq,
                                        int idx, longint unsigned ts);
    return {2'(kind), 2'(line), 5'(ch), 64'(seq), 16'(idx), 64'(ts)};
  endfunction

  function automatic void send_packet(tb_model md, int ch, longint unsigned seq, int line,
                                      longint unsigned ts, longint unsigned t_out,
                                      int corrupt = 0);
    tb_expect e = md.find(ch, seq).exp;
    md.now = t_out;
    for (int m = 0; m < e.nmsg; m++) begin
      int nbeats = (e.len[m] + 15) / 16;
      for (int b = 0; b < nbeats; b++) begin
        int rem = (b == nbeats - 1) ? e.len[m] - 16 * b : 16;
        logic [15:0] keep = (rem == 16) ? 16'hFFFF : (16'h1 << rem) - 16'h1;
        logic [127:0] data = e.beats[e.first_beat[m] + b];
        if (corrupt == 1 && m == 0 && b == 0) data[5] = ~data[5];
        if (corrupt == 2 && b == nbeats - 1) keep = 16'hFFFF;
        md.on_beat(data, keep, b == nbeats - 1,
                   user(KindData, line, ch, seq, m, corrupt == 3 && b == 1 ? ts + 1 : ts),
                   t_out);
        t_out++;
      end
    end
  endfunction

  function automatic void send_marker(tb_model md, int kind, int ch, longint unsigned lo,
                                      longint unsigned hi, longint unsigned t_out);
    md.now = t_out;
    md.on_beat({hi, lo}, 16'hFFFF, 1'b1, user(kind, 0, ch, lo, 0, 0), t_out);
  endfunction

  // A channel of ten packets: 0 to 3 direct, 4 a heartbeat, 5 and 6 lost on
  // both lines, then a session reset to 10000.
  // Channel 5 is synchronised by heartbeat 700 alone, so its first visible
  // record is a reset marker.
  function automatic tb_model scenario(bit heartbeat_copy = 1);
    tb_model md = new();
    int lens[$];
    md.quiet = 1;
    md.live = 1;
    md.knob["window"] = 4096;
    md.knob["stale_dist"] = 4096;
    md.knob["peer_wait"] = 100;
    md.knob["retry_interval"] = 100;
    md.knob["retry_limit"] = 1;
    for (int s = 0; s < 10; s++) begin
      lens.delete();
      if (s != 4) begin
        lens.push_back(3 + s);
        lens.push_back(20 + s);
      end
      publish(md, 3, 100 + s, lens);
    end
    lens.delete();
    lens.push_back(40);
    publish(md, 3, 10000, lens);
    lens.delete();
    lens.push_back(1);
    publish(md, 3, 10001, lens);
    for (int s = 0; s < 10; s++) begin
      if (s == 5 || s == 6) continue;
      void'(add_copy(md, 3, 100 + s, LineA, 1000 + 100 * s));
      void'(add_copy(md, 3, 100 + s, LineB, 1030 + 100 * s));
    end
    void'(add_copy(md, 3, 10000, LineA, 3000));
    void'(add_copy(md, 3, 10001, LineB, 3100));
    lens.delete();
    publish(md, 5, 700, lens);
    lens.push_back(12);
    publish(md, 5, 20000, lens);
    if (heartbeat_copy) void'(add_copy(md, 5, 700, LineA, 2500));
    void'(add_copy(md, 5, 20000, LineA, 2600));
    // the message port is free in every cycle
    for (longint unsigned t = 900; t < 4000; t++) md.out_cycle(t, 1);
    return md;
  endfunction

  function automatic void good_stream(tb_model md, int fault);
    for (int s = 0; s < 4; s++) begin
      if (fault == 1 && s == 2) send_packet(md, 3, 101, LineA, 1100, 1200);
      else if (fault == 2 && s == 1) continue;
      else if (fault == 3 && s == 1) send_packet(md, 3, 102, LineA, 1200, 1250);
      else if (fault == 4 && s == 2) send_packet(md, 3, 102, LineA, 1200, 1250, 1);
      else if (fault == 5 && s == 2) send_packet(md, 3, 102, LineB, 1230, 1250);
      else if (fault == 6 && s == 2) send_packet(md, 3, 102, LineA, 1201, 1250);
      else if (fault == 7 && s == 3) send_packet(md, 3, 103, LineA, 1300, 1350, 2);
      else if (fault == 8 && s == 3) send_packet(md, 3, 103, LineA, 1300, 1350, 3);
      else send_packet(md, 3, 100 + s, LineA, 1000 + 100 * s, 1050 + 100 * s);
    end
    if (fault == 9) send_marker(md, KindLoss, 3, 104, 106, 2000);
    else if (fault == 10) send_marker(md, KindLoss, 3, 106, 106, 2000);
    else if (fault == 16) send_marker(md, KindLoss, 3, 105, 106, 3200);
    else if (fault == 20) send_marker(md, KindLoss, 3, 105, 106, 2600);
    else if (fault == 17) begin
      send_packet(md, 3, 105, LineB, 2100, 2200);
      send_marker(md, KindLoss, 3, 106, 106, 2210);
    end else send_marker(md, KindLoss, 3, 105, 106, 2000);
    send_packet(md, 3, 107, LineA, 1700, 2001);
    if (fault != 11) send_packet(md, 3, 108, LineA, 1800, 2010);
    send_packet(md, 3, 109, LineA, 1900, 2020);
    if (fault == 12) send_marker(md, KindReset, 3, 2000, 110, 3050);
    else send_marker(md, KindReset, 3, 10000, 110, 3050);
    send_packet(md, 3, 10000, LineA, 3000, 3060);
    if (fault != 13) send_packet(md, 3, 10001, LineB, 3100, 3160);
    send_marker(md, KindReset, 5, 20000, 701, 2700);
    send_packet(md, 5, 20000, LineA, 2600, 2710);
  endfunction

  task automatic run(int fault, string what);
    tb_model md = scenario(fault != 19);
    tb_frame late;
    model = md;
    if (fault == 14) void'(add_copy(md, 3, 106, LineB, 1650));
    // seq 105's only good copy comes after its gap was due to be declared lost (1708 + 264)
    if (fault == 17) void'(add_copy(md, 3, 105, LineB, 2100));
    if (fault == 15) begin
      late = add_copy(md, 3, 103, LineR, 1290, ClsAuthFail);
      good_stream(md, 0);
      md.errors = 0;
      md = scenario();
      late = add_copy(md, 3, 103, LineR, 1290, ClsAuthFail);
      for (int s = 0; s < 3; s++) send_packet(md, 3, 100 + s, LineA, 1000 + 100 * s, 1050 + 100 * s);
      send_packet(md, 3, 103, LineR, 1290, 1350);
    end else if (fault == 18) begin
      for (int s = 0; s < 4; s++) send_packet(md, 3, 100 + s, LineA, 1000 + 100 * s, 1050 + 100 * s);
      md.now = 3000;
      md.dut_reset();
    end else begin
      good_stream(md, fault);
    end
    md.final_checks();
    if (fault == 0 && md.errors != 0) begin
      $error("model check: clean stream gave %0d errors", md.errors);
      failures++;
    end else if (fault != 0 && md.errors == 0) begin
      $error("model check: fault '%s' not caught", what);
      failures++;
    end else begin
      $display("model check: %s %0d errors", what, md.errors);
    end
  endtask

  initial begin
    run(0, "clean stream");
    run(1, "packet delivered twice");
    run(2, "packet missing, no loss marker");
    run(3, "packets out of order");
    run(4, "wrong byte");
    run(5, "later line chosen as winner");
    run(6, "wrong arrival time");
    run(7, "tkeep past the message end");
    run(8, "sideband changes inside a message");
    run(9, "loss marker over a delivered heartbeat");
    run(10, "loss marker starts above next");
    run(11, "packet with good copies never delivered");
    run(12, "reset marker inside the window");
    run(13, "last packet of the new session missing");
    run(14, "loss declared though a copy came in time");
    run(15, "packet delivered from a failed copy");
    run(16, "loss marker long after its bound");
    run(17, "gap filled after its bound");
    run(18, "gap open past its bound at a block reset");
    run(19, "reset marker on a channel no heartbeat synchronised");
    // Channel 5's reset marker at 2700 is a release of another channel, which
    // lets fault 16's marker wait 566 cycles more, but it comes after this one.
    run(20, "loss marker late with no release of another channel");
    if (failures == 0) $display("PASS model_check");
    $finish;
  end

endmodule
