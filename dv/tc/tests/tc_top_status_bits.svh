// INT_STATUS bits of the capture queue as a read sees them

class tc_top_status_bits extends dmp_tc_top_test;
  localparam int FRAMES_PER_PORT = 132;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task send_events(int per_port);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < per_port; i++) begin
        bit [3:0] message_type = 4'($urandom_range(0, 3));
        void'(env.send(
            p, message(message_type, sequence_of(p, message_type)).octets(), '0, "event"
        ));
      end
    env.drain();
  endtask

  // Read INT_STATUS and compare one bit, on top of the model's check
  task expect_bit(int index, bit value, string name);
    bit [31:0] data;
    env.host.read(REG_INT_STATUS, data);
    progress($sformatf("INT_STATUS 0x%02h, %s expected %0d", data, name, value));
    if (data[index] != value)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "INT_STATUS.%s reads %0d, expected %0d", name, data[index], value));
  endtask

  task body();
    bit [31:0] data;
    setup();
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);
    env.host.write(REG_INT_MASK, 32'h3);

    progress("CAPTURE_LEVEL with one record and a threshold of 1");
    expect_bit(INT_CAPTURE_LEVEL, 1'b0, "CAPTURE_LEVEL");
    send_events(1);
    expect_bit(INT_CAPTURE_LEVEL, 1'b1, "CAPTURE_LEVEL");
    expect_bit(INT_CAPTURE_DROP, 1'b0, "CAPTURE_DROP");

    progress("CAPTURE_LEVEL below a threshold of 16");
    env.host.write(REG_CAPTURE_THRESHOLD, 32'd16);
    expect_bit(INT_CAPTURE_LEVEL, 1'b0, "CAPTURE_LEVEL");
    env.host.write(REG_CAPTURE_THRESHOLD, 32'd1);

    progress("CAPTURE_DROP once the queue is full");
    send_events(FRAMES_PER_PORT);
    env.host.read(REG_CAPTURE_LEVEL, data);
    if (data != CAPTURE_DEPTH)
      dmp_tc_report::error(env.cycle(), $sformatf("CAPTURE_LEVEL %0d with a full queue", data));
    expect_bit(INT_CAPTURE_DROP, 1'b1, "CAPTURE_DROP");
    expect_bit(INT_CAPTURE_LEVEL, 1'b1, "CAPTURE_LEVEL");

    progress("clear CAPTURE_DROP, empty the queue");
    env.host.write(REG_INT_STATUS, 32'h1 << INT_CAPTURE_DROP);
    expect_bit(INT_CAPTURE_DROP, 1'b0, "CAPTURE_DROP");
    env.read_records();
    expect_bit(INT_CAPTURE_LEVEL, 1'b0, "CAPTURE_LEVEL");

    wrap_up();
    measure($sformatf(
            "tc_status_bits_records=%0d dropped=%0d", env.records.size(), env.model.records_dropped
            ));
  endtask
endclass
