// Parser field tests

// Set a port's default PCP, class map and key mode, which take effect at its next activation
task automatic parser_configure(int port, int default_pcp, logic [23:0] pcp_class, bit ip_mode,
                                output bit ok);
  logic [31:0] control = 32'(ip_mode) << 1 | 32'(default_pcp) << 4;
  bit step_ok;
  ok = 1;
  host.set(host.port_reg(port, "PORT_CTRL"), control, ok);
  host.set(host.port_reg(port, "PORT_PCP_CLASS"), pcp_class, ok);
  host.set(host.port_reg(port, "PORT_CMD"), 32'h1, ok);
  ports_wait_state(port, PORT_DOWN, 40_000, step_ok);
  ok &= step_ok;
  host.set(host.port_reg(port, "PORT_CTRL"), control | 32'h1, ok);
  host.set(host.port_reg(port, "PORT_CMD"), 32'h1, ok);
  wait_locked(port, 200_000, step_ok);
  ok &= step_ok;
  board.default_pcp[port] = default_pcp;
  board.pcp_class[port] = pcp_class;
endtask

// Hold the model's reading of each frame against what the generator built
task automatic parser_check_model();
  ets_frame frames[$];
  int disagreements = 0;
  void'(read_frames({cases, "/parser.frames"}, frames));
  foreach (frames[i]) begin
    int tags;
    int unsigned vid;
    int unsigned pcp;
    int unsigned tclass;
    int ptp;
    ets_dpi_frame_clear();
    foreach (frames[i].bytes[b]) ets_dpi_frame_push(frames[i].bytes[b]);
    ets_dpi_frame_parse(0, 24'o76543210, tags, vid, pcp, tclass, ptp);
    if (tags != frames[i].tags || vid != frames[i].vid || pcp != frames[i].pcp ||
        ptp != frames[i].ptp) begin
      disagreements++;
      $display("frame %0d: model tags %0d vid %0d pcp %0d ptp %0d, generator %0d %0d %0d %0d", i,
               tags, vid, pcp, ptp, frames[i].tags, frames[i].vid, frames[i].pcp, frames[i].ptp);
    end
  end
  expect_true(frames.size() > 0 && disagreements == 0, $sformatf(
              "model and generator agree on tags, VID, PCP and PTP of %0d frames", frames.size()));
endtask

// VLAN tags, IPv4 and IPv6 with UDP and TCP, PTP on layer 2 and over UDP
task automatic test_parser_fields();
  bit ok;
  bring_up(8'h42, 8'h40, 128, ok);
  if (!ok) return;
  parser_configure(1, 5, 24'o01234567, 1'b0, ok);
  expect_true(ok, "port 1: default PCP 5, reversed class map, layer 2 keys");
  parser_configure(6, 3, 24'o45670123, 1'b1, ok);
  expect_true(ok, "port 6 at 1 Gb/s: default PCP 3, rotated class map, IP keys");
  parser_check_model();
  send_case("parser.frames", 8'h42);
  wait_sent(2_000_000, ok);
  settle("parser fields of every frame against the model");
endtask

// Run the test called name if this group has it
task automatic run_tests_parser(string name, inout bit found);
  found = 1'b1;
  case (name)
    "parser_fields": test_parser_fields();
    default: found = 1'b0;
  endcase
endtask
