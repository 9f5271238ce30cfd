// s2mm_multi_desc: one ingress packet spanning several receive buffers: the buffers that
// fill first complete with their full size and EOP = 0, the one where the packet ends
// with the bytes received and EOP = 1; the next packet starts in the next buffer. Buffer
// ends inside a beat (the rest of the beat goes on into the next buffer) and on a beat
// boundary; a packet that ends exactly with a buffer (EOP = 1, the next packet in the next
// buffer); unaligned buffers of different sizes; a long chain of small buffers.
class ut_test_s2mm_multi_desc extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_multi_desc");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e     [$];
    ut_exp_desc      x;
    longint unsigned sz    [$];
    longint unsigned total;
    rng = new(env.seed, 606);
    open_s2mm(0, 5);
    // four buffers, one packet ending 100 bytes into the fourth
    sz = '{64'(BURST_BYTES), 64'(DATA_BYTES + 3), 64'(2 * BURST_BYTES + 1), 64'(4 * BURST_BYTES)};
    total = 0;
    foreach (sz[i]) begin
      post_rx(0, dst_base(0) + 64'(i) * 64'h1_0000 + 64'(i), sz[i], x);
      e.push_back(x);
      if (i < 3) total += sz[i];
    end
    void'(send_bytes(0, int'(total) + 100, rng));
    foreach (sz[i]) begin
      expect_wdesc(e[i], (i < 3) ? sz[i] : 64'd100, i == 3, ERR_OK, $sformatf("buffer %0d", i));
    end
    // buffers of whole beats: a packet ending exactly with the second (EOP 1 there)
    e.delete();
    for (int i = 0; i < 3; i++) begin
      post_rx(0, dst_base(0) + 64'h10_0000 + 64'(i) * 64'h1_0000, 64'(2 * DATA_BYTES), x);
      e.push_back(x);
    end
    void'(send_bytes(0, 4 * DATA_BYTES, rng));
    void'(send_bytes(0, DATA_BYTES / 2, rng));
    expect_wdesc(e[0], 64'(2 * DATA_BYTES), 1'b0, ERR_OK, "beat-aligned buffer 0");
    expect_wdesc(e[1], 64'(2 * DATA_BYTES), 1'b1, ERR_OK, "packet ends with buffer 1");
    expect_wdesc(e[2], 64'(DATA_BYTES / 2), 1'b1, ERR_OK, "next packet in buffer 2");
    env.sw.ring(0);
    expect_records(0, 7, 60000);
    // a chain of small buffers (1 to 2 words, any lane): a packet one byte short of the first
    // ten (EOP 1 in the tenth, its last byte unused), one that fills the other ten exactly
    total = 0;
    for (int i = 0; i < 20; i++) begin
      sz[0] = rng.range(1, 64'(2 * DATA_BYTES));
      post_rx(0, dst_base(0) + 64'h40_0000 + 64'(i) * 64'h100 + rng.range(0, 64'h3F), sz[0], x);
      total += sz[0];
      if (i == 9) begin
        env.sw.ring(0);
        void'(send_bytes(0, int'(total) - 1, rng));
        total = 0;
      end
    end
    void'(send_bytes(0, int'(total), rng));
    env.sw.ring(0);
    finish_and_check(150000);
  endtask
endclass
