// Receive records with the domain filter off and on, in domains other than DOMAIN

class tc_top_domain_capture extends dmp_tc_top_test;
  localparam int ROUNDS = 6;
  localparam bit [7:0] DOMAINS[3] = '{8'd0, 8'd3, 8'd7};

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  // Event messages in each domain on every port, captured but not forwarded
  task traffic(output int sent, output int in_domain);
    sent = 0;
    in_domain = 0;
    for (int i = 0; i < ROUNDS; i++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit [3:0] message_type = 4'($urandom_range(0, 3));
        bit [7:0] domain = DOMAINS[(i+p)%3];
        void'(env.send(
            p,
            message(
                message_type, sequence_of(p, message_type), domain, i % 4
            ).octets(),
            '0,
            "event in a domain"
        ));
        sent++;
        if (domain == 8'd3) in_domain++;
      end
    env.drain();
  endtask

  // Read the queue and check the count and domains of the new records
  task check_records(string phase, int expected, bit only_domain);
    int first = env.records.size();
    env.read_records();
    progress($sformatf(
             "%s: %0d records read, %0d expected", phase, env.records.size() - first, expected));
    if (env.records.size() - first != expected)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "%s: %0d records read, %0d expected", phase, env.records.size() - first, expected));
    for (int i = first; i < env.records.size(); i++)
      if (only_domain && env.records[i].domain != 8'd3)
        dmp_tc_report::error(
            env.cycle(), $sformatf(
            "%s: record %s passed the filter on domain 3", phase, record_text(env.records[i])));
  endtask

  task body();
    int sent;
    int in_domain;
    setup();
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);

    progress("filter off with DOMAIN 3, event messages in domains 0, 3 and 7");
    env.host.write(REG_DOMAIN, 32'h003);
    traffic(sent, in_domain);
    check_records("filter off", sent, 1'b0);

    progress("filter on domain 3");
    env.host.write(REG_DOMAIN, 32'h103);
    traffic(sent, in_domain);
    check_records("filter on", in_domain, 1'b1);

    wrap_up();
    measure(
        $sformatf(
        "tc_domain_capture_records=%0d entered=%0d", env.records.size(), env.model.records_entered
        ));
  endtask
endclass
