// Parser testbench: replays the generated port stream and compares every output pulse with the model
module tb_parser;
  import ut_pkg::*;

  localparam int unsigned MAX_CFGS = 16;
  localparam int unsigned DRAIN_CYCLES = 16;
  localparam int unsigned MAX_REPORTS = 20;

  typedef enum int unsigned {
    EV_HDR   = 0,
    EV_FIELD = 1,
    EV_VRD   = 2,
    EV_DROP  = 3,
    EV_DONE  = 4,
    EV_KINDS = 5
  } ev_kind_e;

  typedef struct packed {
    logic [31:0] cycle;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] d;
    logic [63:0] e;
    logic [63:0] f;
    logic [63:0] g;
  } event_t;

  typedef struct packed {
    logic rst_n;
    logic valid;
    logic [FEED_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic last;
    logic err;
    logic init_done;
    logic [3:0] cfg;
  } row_t;

  logic clk;
  logic rst_n;
  logic valid;
  logic [FEED_W-1:0] data;
  logic [KEEP_W-1:0] keep;
  logic last;
  logic err;
  line_cfg_t cfg;
  logic init_done;
  logic hdr_valid;
  pkt_hdr_t hdr;
  logic field_valid;
  line_field_t field;
  logic vrd_valid;
  line_verdict_t vrd;
  logic drop_valid;
  drop_e drop_reason;
  logic frame_done;
  logic frame_bad;
  logic frame_long;

  line_cfg_t cfgs[MAX_CFGS];
  row_t rows[$];
  event_t expected[EV_KINDS][$];

  int unsigned cycle;
  int unsigned watchdog_limit;
  int unsigned passed;
  int unsigned failed;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned lat_fields;
  int unsigned verdict_seen[16];
  int unsigned drop_seen[16];

  ut_rx_parser u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (valid),
      .i_data       (data),
      .i_keep       (keep),
      .i_last       (last),
      .i_err        (err),
      .i_cfg        (cfg),
      .i_init_done  (init_done),
      .o_hdr_valid  (hdr_valid),
      .o_hdr        (hdr),
      .o_field_valid(field_valid),
      .o_field      (field),
      .o_vrd_valid  (vrd_valid),
      .o_vrd        (vrd),
      .o_drop_valid (drop_valid),
      .o_drop_reason(drop_reason),
      .o_frame_done (frame_done),
      .o_frame_bad  (frame_bad),
      .o_frame_long (frame_long)
  );

  // Clock and cycle watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ((watchdog_limit != 0) && (cycle > watchdog_limit)) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // Input files
  task automatic load();
    int fd;
    int n;
    logic [31:0] kind;
    logic [31:0] at;
    logic [63:0] v[7];
    logic [31:0] r[8];
    logic [$bits(line_cfg_t)-1:0] word;
    event_t ev;
    row_t row;

    fd = $fopen("cfg.txt", "r");
    if (fd == 0) $fatal(1, "cannot open cfg.txt");
    for (int i = 0; i < MAX_CFGS; i++) cfgs[i] = '0;
    for (int i = 0; i < MAX_CFGS && !$feof(fd); i++) begin
      if ($fscanf(fd, "%h\n", word) == 1) cfgs[i] = line_cfg_t'(word);
    end
    $fclose(fd);

    fd = $fopen("stim.txt", "r");
    if (fd == 0) $fatal(1, "cannot open stim.txt");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %h %h %h %h %h %h %h\n", r[0], r[1], r[2], r[3], r[4], r[5], r[6], r[7]);
      if (n != 8) $fatal(1, "stim.txt: bad line after row %0d", rows.size());
      row.rst_n = r[0][0];
      row.valid = r[1][0];
      row.data = r[2];
      row.keep = r[3][KEEP_W-1:0];
      row.last = r[4][0];
      row.err = r[5][0];
      row.init_done = r[6][0];
      row.cfg = r[7][3:0];
      rows.push_back(row);
    end
    $fclose(fd);

    fd = $fopen("expect.txt", "r");
    if (fd == 0) $fatal(1, "cannot open expect.txt");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %h %h %h %h %h %h %h %h\n", kind, at, v[0], v[1], v[2], v[3], v[4], v[5],
                  v[6]);
      if (n != 9 || kind >= EV_KINDS) $fatal(1, "expect.txt: bad line");
      ev = '{cycle: at, a: v[0], b: v[1], c: v[2], d: v[3], e: v[4], f: v[5], g: v[6]};
      expected[kind].push_back(ev);
    end
    $fclose(fd);
  endtask

  task automatic fail(input string what);
    failed++;
    if (failed <= MAX_REPORTS) $display("cycle %0d: %s", cycle, what);
  endtask

  // One output kind in one cycle
  task automatic check(input ev_kind_e kind, input logic seen, input event_t got,
                       input int unsigned at);
    event_t want;
    logic   same;
    if (seen) begin
      if (expected[kind].size() == 0 || expected[kind][0].cycle != at) begin
        fail(
            $sformatf(
            "unexpected %s %h %h %h %h %h %h", kind.name(), got.a, got.b, got.c, got.d, got.e, got.f
            ));
        return;
      end
      want = expected[kind].pop_front();
      unique case (kind)
        EV_HDR: same = (got.a == want.a) && (got.b == want.b) && (got.c == want.c);
        EV_FIELD:
        same = (got.a == want.a) && (got.b == want.b) && (got.c == want.c) &&
               (got.d == want.d) && (got.e == want.e) && (got.f == want.f);
        EV_VRD, EV_DONE: same = (got.a == want.a) && (got.b == want.b);
        default: same = (got.a == want.a);
      endcase
      if (same) begin
        passed++;
      end else begin
        fail($sformatf(
             "%s got %h %h %h %h %h %h want %h %h %h %h %h %h",
             kind.name(),
             got.a,
             got.b,
             got.c,
             got.d,
             got.e,
             got.f,
             want.a,
             want.b,
             want.c,
             want.d,
             want.e,
             want.f
             ));
      end
      if (kind == EV_FIELD) begin
        lat_fields++;
        if (at - want.g < lat_min) lat_min = at - want.g;
        if (at - want.g > lat_max) lat_max = at - want.g;
        if (at - want.g != 1)
          fail($sformatf("field left %0d cycles after its last byte", at - want.g));
      end
    end else if (expected[kind].size() != 0 && expected[kind][0].cycle == at) begin
      want = expected[kind].pop_front();
      fail($sformatf(
           "missing %s %h %h %h %h %h %h",
           kind.name(),
           want.a,
           want.b,
           want.c,
           want.d,
           want.e,
           want.f
           ));
    end
  endtask

  task automatic check_outputs(input int unsigned at);
    event_t got;
    got   = '0;
    got.a = 64'(hdr.frame_id);
    got.b = hdr.seq;
    got.c = 64'(hdr.count);
    check(EV_HDR, hdr_valid, got, at);

    got   = '0;
    got.a = 64'(field.frame_id);
    got.b = 64'(field.msg_idx);
    got.c = 64'(field.mtype);
    got.d = 64'(field.field);
    got.e = 64'(field.last);
    got.f = 64'(field.data);
    check(EV_FIELD, field_valid, got, at);

    got   = '0;
    got.a = 64'(vrd.frame_id);
    got.b = 64'(vrd.verdict);
    check(EV_VRD, vrd_valid, got, at);
    if (vrd_valid) verdict_seen[vrd.verdict]++;

    got   = '0;
    got.a = 64'(drop_reason);
    check(EV_DROP, drop_valid, got, at);
    if (drop_valid) drop_seen[drop_reason]++;

    got   = '0;
    got.a = 64'(frame_bad);
    got.b = 64'(frame_long);
    check(EV_DONE, frame_done, got, at);
    if (frame_bad && !frame_done) fail("frame_bad without frame_done");
    if (frame_long && !frame_done) fail("frame_long without frame_done");
  endtask

  // Stimulus and checks, one row a cycle
  initial begin
    logic armed;
    row_t row;

    cycle = 0;
    watchdog_limit = 0;
    passed = 0;
    failed = 0;
    lat_min = '1;
    lat_max = 0;
    lat_fields = 0;
    for (int i = 0; i < 16; i++) begin
      verdict_seen[i] = 0;
      drop_seen[i] = 0;
    end
    rst_n = 1'b0;
    valid = 1'b0;
    data = '0;
    keep = '0;
    last = 1'b0;
    err = 1'b0;
    init_done = 1'b0;
    cfg = '0;
    load();
    watchdog_limit = rows.size() + DRAIN_CYCLES + 100;
    if (rows.size() == 0) $fatal(1, "empty stimulus");

    armed = 1'b0;
    for (int unsigned c = 0; c < rows.size() + DRAIN_CYCLES; c++) begin
      @(negedge clk);
      if (armed) check_outputs(c);
      row = (c < rows.size()) ? rows[c] : '{rst_n: 1'b1, init_done: 1'b1, default: '0};
      rst_n = row.rst_n;
      valid = row.valid;
      data = row.data;
      keep = row.keep;
      last = row.last;
      err = row.err;
      init_done = row.init_done;
      cfg = cfgs[row.cfg];
      if (!row.rst_n) armed = 1'b1;
    end

    for (int k = 0; k < EV_KINDS; k++) begin
      while (expected[k].size() != 0) begin
        void'(expected[k].pop_front());
        fail($sformatf("expected %s never seen", ev_kind_e'(k)));
      end
    end

    $display(
        "verdicts seen: GOOD %0d FCS %0d MAC_ERR %0d RUNT %0d TRUNC %0d UDP_LEN %0d MSG_COUNT %0d MSG_FORMAT %0d LONG %0d",
        verdict_seen[VRD_GOOD], verdict_seen[VRD_FCS], verdict_seen[VRD_MAC_ERR],
        verdict_seen[VRD_RUNT], verdict_seen[VRD_TRUNC], verdict_seen[VRD_UDP_LEN],
        verdict_seen[VRD_MSG_COUNT], verdict_seen[VRD_MSG_FORMAT], verdict_seen[VRD_LONG]);
    $display("drops seen: %0d", drop_seen.sum());
    for (int i = 1; i < 16; i++) begin
      if (drop_seen[i] != 0) $display("  reason %0d: %0d", i, drop_seen[i]);
    end
    $display("field latency: %0d fields, min %0d max %0d cycles after the last byte", lat_fields,
             lat_min, lat_max);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "parser test failed");
    $finish;
  end

endmodule
