// Random traffic mix over many subscriptions

class top_random extends dmp_top_test;
  localparam int SUBS = 320;
  localparam int FRAMES = 12000;

  bit [31:0] st[SUBS];
  bit [31:0] sq[SUBS];
  bit [31:0] conf_rev[SUBS];
  bit [31:0] tal[SUBS];
  bit sim_mode[SUBS];
  bit silent[SUBS];
  int kinds[string];
  bit stop_host;

  function new(dmp_env env);
    super.new(env);
  endfunction

  static function bit [31:0] next_count(bit [31:0] value);
    return (value == 32'hFFFF_FFFF) ? 32'd1 : value + 1;
  endfunction

  // One frame of a random kind
  function dmp_tap_job make_frame();
    dmp_goose_frame frame;
    dmp_tap_job job;
    octets_t octets;
    int sub;
    int roll = $urandom_range(0, 99);
    string kind;

    do sub = $urandom_range(0, SUBS - 1); while (silent[sub]);
    frame = goose_frame(subscription_key(sub), st[sub], sq[sub], conf_rev[sub], tal[sub]);
    frame.has_simulation = sim_mode[sub] || $urandom_range(0, 3) == 0;
    frame.simulation = sim_mode[sub];
    frame.has_go_id = $urandom_range(0, 1);
    frame.pad_to = ($urandom_range(0, 1) == 0) ? 60 : 0;
    frame.fcs_octets = ($urandom_range(0, 1) == 0) ? 4 : 0;
    frame.all_data_octets = $urandom_range(0, 200);

    if (roll < 30) begin
      kind = "retransmission";
      sq[sub] = next_count(sq[sub]);
      frame.sq_num = sq[sub];
    end else if (roll < 40) begin
      kind = "new event";
      st[sub] = next_count(st[sub]);
      sq[sub] = 0;
      frame.st_num = st[sub];
      frame.sq_num = 0;
    end else if (roll < 44) begin
      kind = "missed";
      st[sub] += $urandom_range(2, 5);
      frame.st_num = st[sub];
    end else if (roll < 50) begin
      kind = "duplicate";
    end else if (roll < 56) begin
      kind = "stale";
      if ($urandom_range(0, 1) == 0) frame.st_num = st[sub] - $urandom_range(1, 3);
      else frame.sq_num = sq[sub] - 1;
    end else if (roll < 66) begin
      kind = "malformed";
      frame.add_fault(fault_e'($urandom_range(0, FAULT_COUNT - 1)));
    end else if (roll < 71) begin
      kind = "non-GOOSE";
      frame.ether_type = ($urandom_range(0, 1) == 0) ? 16'h0800 : 16'h88B9;
    end else if (roll < 76) begin
      kind = "MAC error";
    end else if (roll < 81) begin
      kind = "unmatched";
      frame.appid = 16'hF000 | 16'($urandom_range(0, 255));
    end else if (roll < 85) begin
      kind = "simulation";
      frame.has_simulation = 1'b1;
      frame.simulation = !sim_mode[sub];
    end else if (roll < 89) begin
      kind = "confRev";
      frame.conf_rev = conf_rev[sub] + 1;
    end else if (roll < 92) begin
      kind = "ndsCom";
      frame.has_ndscom = 1'b1;
      frame.ndscom = 1'b1;
    end else if (roll < 95) begin
      kind = "ndsCom false";
      frame.has_ndscom = 1'b1;
      frame.ndscom = 1'b0;
      sq[sub] = next_count(sq[sub]);
      frame.sq_num = sq[sub];
    end else begin
      kind = "short";
      frame.ether_type = 16'h88B8;
      frame.truncate_to = $urandom_range(1, 30);
    end
    kinds[kind]++;

    octets = frame.octets();
    job = new(octets);
    if (kind == "MAC error") begin
      if ($urandom_range(0, 2) == 0) begin
        job.bad_keep_beat = $urandom_range(0, job.beats() - 1);
        job.bad_keep = 2'($urandom_range(0, 2));
      end else job.tuser_beat = $urandom_range(0, job.beats() - 1);
    end
    if ($urandom_range(0, 4) == 0) job.gap_percent = 10;
    return job;
  endfunction

  // Host activity during traffic
  task host_activity();
    bit [31:0] data;
    int sub;
    while (!stop_host) begin
      sub = $urandom_range(0, SUBS - 1);
      case ($urandom_range(
          0, 9
      ))
        0: begin
          // Mode change with the clear option
          conf_rev[sub] = $urandom;
          env.host.config_write(sub, conf_rev[sub], sim_mode[sub], 1'b1, 1'b1);
        end
        1: env.host.state_reset(sub);
        5: begin
          // Interrupt sources and their acknowledge
          env.host.read(REG_INT_STATUS, data);
          env.host.write(REG_INT_STATUS, 32'($urandom));
          env.host.write(REG_QUEUE_THRESHOLD, 32'($urandom_range(0, 6)));
          env.host.write(REG_QUEUE_AGE_LIMIT, 32'($urandom_range(0, 20_000)));
        end
        2: env.host.lookup(subscription_key(sub));
        3: env.host.config_read(sub);
        default: env.check_state(sub);
      endcase
      env.wait_cycles($urandom_range(20, 200));
    end
  endtask

  task body();
    dmp_tap_job job;
    int port;
    bit [31:0] action;

    // Faster time of day so that short TALs lapse within the test
    env.ptp.ps_per_cycle = 50_000;
    env.model.step_threshold_ns = 64'd1000;
    env.reset(10);
    env.wait_ready();
    env.reader.enabled = 1'b1;

    // Random actions, every interrupt source enabled
    env.host.write(REG_INT_ENABLE, 32'h1F);
    action = $urandom;
    env.host.write(REG_ACTION_0, action);
    env.host.write(REG_ACTION_1, 32'($urandom));

    // Subscriptions, a few of them placed in the stash
    for (int sub = 0; sub < SUBS; sub++) begin
      st[sub] = ($urandom_range(0, 9) == 0) ? 32'hFFFF_FFFF - $urandom_range(0, 3) :
          $urandom_range(1, 1000);
      sq[sub] = ($urandom_range(0, 9) == 0) ? 32'hFFFF_FFFF - $urandom_range(0, 3) :
          $urandom_range(0, 50);
      conf_rev[sub] = $urandom_range(1, 5);
      tal[sub] = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 3) : $urandom_range(50, 5000);
      sim_mode[sub] = $urandom_range(0, 7) == 0;
      silent[sub] = $urandom_range(0, 9) == 0;
      env.host.config_write(sub, conf_rev[sub], sim_mode[sub], $urandom_range(0, 5) != 0, 1'b1);
      if (sub % 64 == 7) begin
        env.host.entry_write(env.host.stash_place(sub / 64), subscription_key(sub), 1'b1, sub);
        env.used_subs[sub] = 1'b1;
      end else begin
        env.host.insert(subscription_key(sub), sub);
        env.used_subs[sub] = 1'b1;
      end
    end
    $display("[%0d] %0d subscriptions programmed, %0d moves", env.vif.cycle, SUBS, env.host.moves);

    // Traffic on random ports with the host busy
    fork
      host_activity();
    join_none
    for (int i = 0; i < FRAMES; i++) begin
      job = make_frame();
      do begin
        port = $urandom_range(0, NUM_PORTS - 1);
        if (env.taps[port].jobs.size() > 1) env.wait_cycles(1);
      end while (env.taps[port].jobs.size() > 1);
      job.start_cycle = env.vif.cycle + $urandom_range(0, 30);
      env.taps[port].queue_job(job);
      if (i % 2000 == 1999) $display("[%0d] %0d frames queued", env.vif.cycle, i + 1);
      if ($urandom_range(0, 3) == 0) env.wait_cycles($urandom_range(1, 20));
    end
    env.wait_verdicts();
    stop_host = 1'b1;
    env.wait_cycles(400);
    foreach (kinds[kind]) $display("[%0d] sent %0d %s", env.vif.cycle, kinds[kind], kind);
    read_counters();
  endtask
endclass
