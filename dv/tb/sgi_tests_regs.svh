// Model self-check and register map tests

class sgi_test_regs extends sgi_test_base;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "model_check": test_model_check();
      "reg_map": test_reg_map();
      default: super.body();
    endcase
  endtask

  typedef struct {
    bit [7:0]  offset;
    bit [31:0] reset_value;
    bit [31:0] rw_mask;
    string     name;
  } tb_reg_t;

  function void channel_regs(ref tb_reg_t regs[$]);
    regs = '{
        '{R_CTRL, 0, 32'h0000_000C, "CTRL"},
        '{R_STATUS, 0, 0, "STATUS"},
        '{R_CAUSE, 0, 0, "CAUSE"},
        '{R_CAUSE_EN, 0, ALL_CAUSES, "CAUSE_EN"},
        '{R_PROG_BASE_LO, 0, 32'hFFFF_FFFC, "PROG_BASE_LO"},
        '{R_PROG_BASE_HI, 0, 32'h0000_00FF, "PROG_BASE_HI"},
        '{R_PROG_LEN, 0, 32'h00FF_FFFC, "PROG_LEN"},
        '{R_MODE, 0, 32'h0000_0033, "MODE"},
        '{R_POWER, 0, 32'h000F_00FF, "POWER"},
        '{R_START_TIME_LO, 0, 32'hFFFF_FFFF, "START_TIME_LO"},
        '{R_START_TIME_HI, 0, 32'hFFFF_FFFF, "START_TIME_HI"},
        '{R_PERIOD, 0, 32'hFFFF_FFFF, "PERIOD"},
        '{R_START_LEVEL, 24, 32'h0000_003F, "START_LEVEL"},
        '{R_LOG_CAP, 32'hFFFF, 32'h0000_FFFF, "LOG_CAP"},
        '{R_PC, 0, 0, "PC"},
        '{R_START_STAMP_LO, 0, 0, "START_STAMP_LO"},
        '{R_START_STAMP_HI, 0, 0, "START_STAMP_HI"},
        '{R_END_STAMP_LO, 0, 0, "END_STAMP_LO"},
        '{R_END_STAMP_HI, 0, 0, "END_STAMP_HI"},
        '{R_SIG_LO, 0, 0, "SIG_LO"},
        '{R_SIG_HI, 0, 0, "SIG_HI"},
        '{R_FAIL_COUNT, 0, 0, "FAIL_COUNT"},
        '{R_OVERFLOW_COUNT, 0, 0, "OVERFLOW_COUNT"},
        '{R_BWAIT_COUNT, 0, 0, "BWAIT_COUNT"},
        '{R_UNDERRUN_COUNT, 0, 0, "UNDERRUN_COUNT"},
        '{R_MISSED_COUNT, 0, 0, "MISSED_COUNT"},
        '{R_POLL_ATTEMPTS, 0, 0, "POLL_ATTEMPTS"},
        '{R_POLL_RESP, 0, 0, "POLL_RESP"},
        '{R_HOLD_COUNT, 0, 0, "HOLD_COUNT"},
        '{R_PROG_CRC, 0, 32'hFFFF_FFFF, "PROG_CRC"},
        '{R_VERIFY_LEAD, 0, 32'hFFFF_FFFF, "VERIFY_LEAD"},
        '{R_CRC_RESULT, 0, 0, "CRC_RESULT"},
        '{R_PRPG_LO, 0, 0, "PRPG_LO"},
        '{R_PRPG_HI, 0, 0, "PRPG_HI"}
    };
  endfunction

  function void global_regs(ref tb_reg_t regs[$]);
    regs = '{
        '{8'h00, TB_ID_VALUE, 0, "ID"},
        '{
            8'h04,
            32'(
            NCH
            ) | (
            32'(TB_RING_LINES) << 8
            ) | (
            32'(TB_NUM_SLOTS) << 16
            ) | (
            32'(TB_MAX_PORT_W) << 24
            ),
            0,
            "CONFIG"
        },
        '{8'h08, 32'hFFF, 32'h0000_0FFF, "BUDGET"},
        '{8'h0C, 0, 0, "ADMITTED"},
        '{8'h10, 32'h1000, 32'hFFFF_FFFF, "PREP_LEAD"},
        '{8'h14, 32'h4000, 32'h00FF_FFFF, "HS_TIMEOUT"},
        '{8'h20, 0, 0, "IRQ_STATUS"},
        '{8'h30, 0, 32'hFFFF_FFF0, "LOG_BASE_LO"},
        '{8'h34, 0, 32'h0000_00FF, "LOG_BASE_HI"},
        '{8'h38, 0, 32'h0000_1F01, "LOG_CTRL"},
        '{8'h3C, 0, 0, "LOG_WPTR"},
        '{8'h40, 0, 32'hFFFF_FFFF, "LOG_RPTR"},
        '{8'h44, 0, 0, "LOG_STATUS"},
        '{8'h48, 0, 0, "ECC_CORR_COUNT"},
        '{8'h4C, 0, 0, "ECC_ERR_COUNT"},
        '{8'h50, 0, 0, "ECC_EVENT"},
        '{8'h54, 0, 0, "ECC_INJECT"}
    };
  endfunction

  // Legal random value for an RW register
  function bit [31:0] legal_value(bit [7:0] offset, bit is_global, bit [31:0] mask);
    bit [31:0] value = $urandom() & mask;
    if (is_global) begin
      if (offset == 8'h38) value = (value & 32'h1) | (32'(urand(4, 20)) << 8);
    end else begin
      if (offset == R_MODE) value = urand(0, 2) | (chance(50) ? MODE_CRC_EN : 0) | (chance(50) ? MODE_SELF_TEST : 0);
      if (offset == R_START_LEVEL) value = urand(0, TB_START_LEVEL_MAX);
      if (offset == R_CTRL) value = value & CTRL_PERIODIC;
    end
    return value;
  endfunction

  // Builder and decoder against the worked example of the program format
  task automatic test_model_check();
    sgi_program          prog = new("worked_example");
    sgi_instr            check;
    bit           [31:0] expected                     [$];
    sgi_decoder          decoder = new();
    sgi_rsp_model        rsp = new(3, RES_BIT_MODE);
    int                  polls_seen;
    int                  collects_seen;
    int                  timeouts_seen;
    prog.base_offset = 4;
    prog.select(1);
    begin
      sgi_instr wir = prog.shift(5, 0, 0, 0, 0);
      wir.stim = '{0, 1, 1, 0, 1};
    end
    prog.update();
    prog.select(0);
    prog.port(3, 1, 2);
    prog.misr(64'h1B, 64'h0);
    prog.pattern(7);
    begin
      sgi_instr scan = prog.shift(2, 0, 1, 0, 1);
      scan.stim = '{3'b101, 3'b001};
      scan.expv = '{3'b011, 3'b111};
    end
    check = prog.check(64'h1234_5678_9ABC_DEF0);
    prog.end_program();
    prog.pack();
    expected = '{
        32'h0200_0001,
        32'h1000_0000,
        32'h0000_0005,
        32'h0000_0016,
        32'h1200_0000,
        32'h0200_0000,
        32'h0100_0122,
        32'h3000_0000,
        32'h0000_001B,
        32'h0000_0000,
        32'h0000_0000,
        32'h0000_0000,
        32'h2000_0007,
        32'h0000_0003,
        32'h1000_0012,
        32'h0000_0002,
        32'h0000_0E5D,
        32'h3100_0000,
        32'h9ABC_DEF0,
        32'h1234_5678,
        32'h3F00_0000
    };
    sgi_report::check(prog.words.size() == expected.size(), name, $sformatf(
                      "%0d words, expected %0d", prog.words.size(), expected.size()));
    foreach (expected[i]) begin
      sgi_report::check(prog.words[i] == expected[i], name, $sformatf(
                        "word at offset %h is %h, expected %h", 4 * i, prog.words[i], expected[i]));
    end

    // Decoder: steps, records and the pattern line count
    decoder.decode(prog.words, prog.length_bytes(), 4);
    sgi_report::check(decoder.steps.size() == 7, name, $sformatf(
                      "%0d decoded steps, expected 7", decoder.steps.size()));
    if (decoder.steps.size() == 7) begin
      sgi_report::check(
          decoder.steps[0].kind == SK_SHIFT && decoder.steps[0].select &&
                        decoder.steps[0].count == 5 && decoder.steps[0].stim[4] == 1,
          name, "WIR shift decoded wrong");
      sgi_report::check(
          decoder.steps[3].kind == SK_BOUNDARY && decoder.steps[3].line_index == 3 &&
                        decoder.steps[3].line_count == 3 && decoder.steps[3].pattern == 7,
          name, "PATTERN decoded wrong");
      sgi_report::check(
          decoder.steps[4].kind == SK_SHIFT && decoder.steps[4].par &&
                        decoder.steps[4].width == 3 && decoder.steps[4].stim[0] == 3'b101 &&
                        decoder.steps[4].expv[0] == 3'b011 && decoder.steps[4].stim[1] == 3'b001 &&
                        decoder.steps[4].expv[1] == 3'b111 && !decoder.steps[4].select,
          name, "scan shift decoded wrong");
      sgi_report::check(decoder.steps[6].kind == SK_END, name, "END not decoded");
    end

    // Length and opcode errors
    decoder.decode(prog.words, 4 * 15, 4);
    sgi_report::check(
        decoder.steps[$].kind == SK_ERROR && decoder.steps[$].cause == CA_LENGTH_ERROR, name,
        "SHIFT cut by PROG_LEN not a LENGTH_ERROR");
    prog.words[6] = 32'h0100_0022;
    decoder.decode(prog.words, prog.length_bytes(), 4);
    sgi_report::check(
        decoder.steps[$].kind == SK_ERROR && decoder.steps[$].cause == CA_ILLEGAL_INSTR, name,
        "PORT with D = 1 not an ILLEGAL_INSTR");

    // DCMP: levels and capture-follow stamped into the later steps, reserved bits illegal
    begin
      sgi_program dcmp_prog = new("dcmp");
      dcmp_prog.dcmp(4'h5, 4'hA);
      dcmp_prog.capture();
      dcmp_prog.dcmp(4'h3, 4'h0);
      dcmp_prog.idle(2);
      dcmp_prog.end_program();
      dcmp_prog.pack();
      sgi_report::check(dcmp_prog.words[0] == 32'h0400_0A05, name, $sformatf(
                        "DCMP word %h, expected 04000A05", dcmp_prog.words[0]));
      decoder.decode(dcmp_prog.words, dcmp_prog.length_bytes(), 0);
      sgi_report::check(
          decoder.steps.size() == 3 && decoder.steps[0].dcmp_value() == 4'hF &&
              decoder.steps[1].dcmp_value() == 4'h3 && decoder.steps[2].kind == SK_END, name,
          "DCMP levels and capture-follow not stamped into the steps");
      dcmp_prog.words[0] = 32'h0400_1005;
      decoder.decode(dcmp_prog.words, dcmp_prog.length_bytes(), 0);
      sgi_report::check(
          decoder.steps.size() == 1 && decoder.steps[0].kind == SK_ERROR &&
              decoder.steps[0].cause == CA_ILLEGAL_INSTR, name,
          "DCMP with a reserved bit not an ILLEGAL_INSTR");
    end

    // MISR update and bit records
    rsp.misr_load(64'h1B, 64'h8000_0000_0000_0001);
    rsp.beat(32'h5, 32'h4, 32'hFFFF_FFF8, 1, 7, 2, 3);
    sgi_report::check(rsp.sig == ((64'h0000_0000_0000_0002 ^ 64'h1B) ^ 64'h5), name, $sformatf(
                      "MISR %h", rsp.sig));
    sgi_report::check(
        rsp.records.size() == 1 && rsp.records[0] == {32'h5, 32'h1, 8'h0, 24'd2, 4'd2, 4'd3, 24'd7},
        name, "bit record wrong");

    // DATA records of 24 lanes over 6 cycles, worked out by hand: two records of 64 bits closed
    // in cycles 2 and 5, and the last 16 bits closed by the last cycle
    begin
      sgi_rsp_model data = new(5, RES_CORE_MODE);
      bit [127:0] expected_data[$];
      expected_data = '{
          128'hC322_A5C3_11A5_C300_4000_0000_3500_0009,
          128'h55A5_C344_A5C3_33A5_4000_0002_3500_0009,
          128'h0000_0000_0000_A5C3_1000_0005_3500_0009
      };
      for (int p = 0; p < 6; p++) data.collect(32'hA5_C300 + 32'(17 * p), 24, p, 6, 9);
      sgi_report::check(data.records.size() == 3 && data.data_records == 3, name, $sformatf(
                        "%0d DATA records, expected 3", data.records.size()));
      foreach (expected_data[i]) begin
        if (i < data.records.size()) begin
          sgi_report::check(data.records[i] == expected_data[i], name, $sformatf(
                            "DATA record %0d %h, expected %h", i, data.records[i], expected_data[i]
                            ));
        end
      end
    end

    // POLL fields, and its checks in the order of the specification
    begin
      sgi_program poll_prog = new("poll");
      poll_prog.port(4, 1, 3);
      void'(poll_prog.poll(5, 7, 3, 32'h1234_5678, 32'h8765_4321, 32'hFFFF_0000, 1));
      poll_prog.end_program();
      poll_prog.pack();
      sgi_report::check(poll_prog.words[1] == 32'h1500_0001 && poll_prog.words[3] == 32'h0003_0007,
                        name, "POLL words");
      decoder.decode(poll_prog.words, poll_prog.length_bytes(), 0);
      sgi_report::check(
          decoder.steps.size() == 2 && decoder.steps[0].kind == SK_POLL &&
              decoder.steps[0].count == 5 && decoder.steps[0].interval == 7 &&
              decoder.steps[0].limit == 3 && decoder.steps[0].poll_fill == 32'h1234_5678 &&
              decoder.steps[0].poll_expect == 32'h8765_4321 &&
              decoder.steps[0].poll_mask == 32'hFFFF_0000 && decoder.steps[0].poll_update &&
              decoder.steps[0].width == 4 && decoder.steps[0].divide == 3 &&
              decoder.steps[0].attempt_length() == 3 * (1 + 5 + 2) + 4, name,
          "POLL decoded wrong");
      decoder.decode(poll_prog.words, 4 * 6, 0);
      sgi_report::check(decoder.steps[$].cause == CA_LENGTH_ERROR, name,
                        "POLL without its MASK word not a LENGTH_ERROR");
      poll_prog.words[1] = 32'h1500_0003;
      decoder.decode(poll_prog.words, 4 * 2, 0);
      sgi_report::check(decoder.steps[$].cause == CA_ILLEGAL_INSTR, name,
                        "POLL with a reserved bit and no extension words not an ILLEGAL_INSTR");
      poll_prog.words[1] = 32'h1500_0000;
      poll_prog.words[3] = 32'h0000_0007;
      decoder.decode(poll_prog.words, 4 * 6, 0);
      sgi_report::check(decoder.steps[$].cause == CA_LENGTH_ERROR, name,
                        "POLL with LIMIT 0 and a missing word not a LENGTH_ERROR");
      decoder.decode(poll_prog.words, poll_prog.length_bytes(), 0);
      sgi_report::check(decoder.steps[$].cause == CA_ILLEGAL_INSTR, name,
                        "POLL with LIMIT 0 not an ILLEGAL_INSTR");
    end

    // Pins played from the schedule give the model's responses
    for (int round = 0; round < 20; round++) begin
      sgi_wrapper_model         source = sgi_core_factory::make(round, urand(1, 8), 4, 30);
      sgi_gen_cfg               cfg = random_cfg();
      sgi_scan_gen              gen;
      sgi_program               built;
      sgi_job_prediction        pred;
      sgi_wrapper_model         pins;
      tb_expect_t               e;
      bit                [31:0] sampled                                                    [$];
      cfg.random_steps = 1;
      cfg.fill_stim = 1;
      cfg.serial_scan = chance(20);
      gen = new(source, cfg, "loop");
      built = gen.build();
      pred = sgi_ref_model::predict(built.words, built.length_bytes(), built.base_offset, 0,
                                    cfg.mode, source.clone());
      pins = source.clone();
      e = '{default: 0};
      foreach (pred.steps[i]) begin
        sgi_step step = pred.steps[i];
        if (!step.timed()) continue;
        for (int j = 0; j < step.length(); j++) begin
          sgi_replay::step_frame(step, j, e);
          pins.pin_cycle(1'b1, e.wrck, e.sel, e.shift, e.capt, e.upd, e.wsi, e.wpi, e.dcmp);
          if (step.kind == SK_ATSPEED && j == 1)
            pins.atspeed(step.pulses, step.los, e.wsi, e.wpi, e.sel, e.dcmp);
          if (step.kind == SK_SHIFT && step.rsp && j % step.divide == wrck_low(
                  step.divide
              ) - 1) begin
            sampled.push_back(step.par ? (pins.wpo & low_mask(step.width)) : {31'h0, pins.wso});
          end
        end
      end
      sgi_report::check(sampled.size() == pred.responses.size(), name, $sformatf(
                        "round %0d: %0d sampled responses, model has %0d",
                        round,
                        sampled.size(),
                        pred.responses.size()
                        ));
      foreach (sampled[i]) begin
        if (i < pred.responses.size() && sampled[i] != pred.responses[i]) begin
          sgi_report::fail(name, $sformatf(
                           "round %0d: response %0d from the pins %h, model %h",
                           round,
                           i,
                           sampled[i],
                           pred.responses[i]
                           ));
          break;
        end
      end
      sgi_report::check(pred.final_kind == SK_END && pred.rsp.fail_count == 0, name, $sformatf(
                        "round %0d: generated program does not pass on its own core", round));
    end
    // Pins played from the POLL and COLLECT schedule give the model's attempts and DATA records
    for (int round = 0; round < 20; round++) begin
      sgi_wrapper_model         source = sgi_core_factory::make(round, urand(1, 8), 4, 30);
      sgi_gen_cfg               cfg = random_cfg();
      sgi_scan_gen              gen;
      sgi_program               built;
      sgi_job_prediction        pred;
      sgi_wrapper_model         pins;
      sgi_rsp_model             collected = new(0, cfg.mode);
      tb_expect_t               e;
      bit                [31:0] poll_seen                                                  [$];
      bit                [31:0] poll_model                                                 [$];
      bit                [127:0] data_model                                                [$];
      source.add_status_register($urandom() & ~32'h1, $urandom() | 32'h1, urand(1, 4));
      cfg.random_steps = 1;
      cfg.fill_stim = 1;
      cfg.serial_scan = chance(20);
      cfg.poll_pct = 70;
      cfg.collect_pct = 50;
      cfg.poll_timeout_pct = 10;
      gen = new(source, cfg, "bist_loop");
      built = gen.build();
      pred = sgi_ref_model::predict(built.words, built.length_bytes(), built.base_offset, 0,
                                    cfg.mode, source.clone());
      pins = source.clone();
      e = '{default: 0};
      foreach (pred.steps[i]) begin
        sgi_step step = pred.steps[i];
        int      span = step.attempt_length() + step.interval;
        int      low = wrck_low(step.divide);
        if (i > pred.last_step) break;
        if (!step.timed()) continue;
        if (step.kind == SK_POLL) foreach (step.attempt_resp[a]) poll_model.push_back(step.attempt_resp[a]);
        for (int j = 0; j < step.length(); j++) begin
          sgi_replay::step_frame(step, j, e);
          pins.pin_cycle(1'b1, e.wrck, e.sel, e.shift, e.capt, e.upd, e.wsi, e.wpi, e.dcmp);
          if (step.kind == SK_ATSPEED && j == 1)
            pins.atspeed(step.pulses, step.los, e.wsi, e.wpi, e.sel, e.dcmp);
          if (step.kind == SK_SHIFT && step.collect && j % step.divide == low - 1) begin
            collected.collect(step.par ? (pins.wpo & low_mask(step.width)) : {31'h0, pins.wso},
                              step.width, j / step.divide, step.count, step.pattern);
          end
          if (step.kind == SK_POLL) begin
            int t = j % span;
            int u = t - step.divide;
            if (t == 0) poll_seen.push_back(0);
            if (u >= 0 && u < step.divide * step.count && u % step.divide == low - 1) begin
              bit [31:0] value = step.par ? pins.wpo : {31'h0, pins.wso};
              for (int lane = 0; lane < step.width; lane++) begin
                int bit_index = (u / step.divide) * step.width + lane;
                if (bit_index < 32) poll_seen[$][bit_index] = value[lane];
              end
            end
          end
        end
      end
      foreach (pred.rsp.records[i]) if (pred.rsp.records[i][31:28] == 3) data_model.push_back(pred.rsp.records[i]);
      sgi_report::check(poll_seen == poll_model, name, $sformatf(
                        "round %0d: POLL responses from the pins differ from the model's (%0d and %0d attempts)",
                        round, poll_seen.size(), poll_model.size()));
      sgi_report::check(collected.records == data_model, name, $sformatf(
                        "round %0d: DATA records from the pins differ from the model's (%0d and %0d)",
                        round, collected.records.size(), data_model.size()));
      if (pred.has_poll) polls_seen++;
      if (pred.has_collect) collects_seen++;
      if (pred.cause == CA_POLL_TIMEOUT) timeouts_seen++;
    end
    result($sformatf("POLL and COLLECT loop: %0d programs with POLL, %0d with COLLECT, %0d time out",
                     polls_seen, collects_seen, timeouts_seen));
    require(polls_seen > 0 && collects_seen > 0, "POLL and COLLECT programs played from the pins");

    check_crc_model();
    require(sgi_report::checks > 60, "model checks");
  endtask

  // CRC-32 against the check values of the standard, and the END rules of a checked run
  function void check_crc_model();
    byte unsigned      text[$];
    string             digits = "123456789";
    string             fox = "The quick brown fox jumps over the lazy dog";
    bit         [31:0] value;
    sgi_decoder        decoder = new();
    bit         [31:0] program_words[$] = '{32'h1400_0010, 32'h3F00_0000};

    // Known values of the standard
    foreach (digits[i]) text.push_back(byte'(digits[i]));
    value = crc32_bytes(text);
    sgi_report::check(value == 32'hCBF4_3926, name, $sformatf(
                      "CRC-32 of \"123456789\" %h, expected cbf43926", value));
    text.delete();
    foreach (fox[i]) text.push_back(byte'(fox[i]));
    value = crc32_bytes(text);
    sgi_report::check(value == 32'h414F_A339, name, $sformatf(
                      "CRC-32 of the fox sentence %h, expected 414fa339", value));
    text.delete();
    value = crc32_bytes(text);
    sgi_report::check(value == 32'h0, name, $sformatf("CRC-32 of no bytes %h, expected 0", value));

    // Words are taken low byte first
    value = crc32_words('{32'h3433_3231, 32'h3837_3635}, 8);
    sgi_report::check(value == 32'h9AE0_DAAF, name, $sformatf(
                      "CRC-32 of the words of \"12345678\" %h, expected 9ae0daaf", value));
    value = crc32_words('{32'h3F00_0000}, 4);
    sgi_report::check(value == 32'h9722_F221, name, $sformatf(
                      "CRC-32 of an END word %h, expected 9722f221", value));

    // Matching CRC: END runs
    decoder.crc_en = 1;
    decoder.prog_crc = crc32_words(program_words, 8);
    decoder.decode(program_words, 8, 0);
    sgi_report::check(decoder.steps.size() == 2 && decoder.steps[1].kind == SK_END, name,
                      "checked run with a matching CRC does not end with END");

    // One flipped bit: CRC_ERROR where END would run
    decoder.prog_crc ^= 32'h0000_0100;
    decoder.decode(program_words, 8, 0);
    sgi_report::check(decoder.steps.size() == 2 && decoder.steps[1].kind == SK_ERROR &&
                          decoder.steps[1].cause == CA_CRC_ERROR && decoder.steps[1].word_index == 1,
                      name, "checked run with a wrong CRC does not end with CRC_ERROR at END");

    // END before the last word: LENGTH_ERROR, whatever the CRC
    program_words.push_back(32'h1400_0004);
    decoder.prog_crc = crc32_words(program_words, 12);
    decoder.decode(program_words, 12, 0);
    sgi_report::check(decoder.steps.size() == 2 && decoder.steps[1].kind == SK_ERROR &&
                          decoder.steps[1].cause == CA_LENGTH_ERROR,
                      name, "checked run with END before the last word does not end with LENGTH_ERROR");

    // Without the check the same image ends at END
    decoder.crc_en = 0;
    decoder.decode(program_words, 12, 0);
    sgi_report::check(decoder.steps.size() == 2 && decoder.steps[1].kind == SK_END, name,
                      "unchecked run with END before the last word does not end with END");
  endfunction

  task automatic test_reg_map();
    tb_reg_t        gregs                    [$];
    tb_reg_t        cregs                    [$];
    bit      [31:0] data;
    longint         last;
    int             busy = urand(0, NCH - 1);
    int             other = (busy + 1) % NCH;
    global_regs(gregs);
    channel_regs(cregs);

    // Reset values
    sgi_report::info(name, "reset values");
    foreach (gregs[i]) env.expect_reg(13'(gregs[i].offset), gregs[i].reset_value, gregs[i].name);
    for (int c = 0; c < NCH; c++) begin
      foreach (cregs[i]) begin
        env.expect_reg(chan_addr(c, cregs[i].offset), cregs[i].reset_value, $sformatf(
                       "ch%0d %s", c, cregs[i].name));
      end
    end

    // Timer: value of the first access cycle, high half latched
    sgi_report::info(name, "timer");
    repeat (4) begin
      env.read_at(A_TIMER_LO, data, last);
      sgi_report::check(longint'(data) == env.timer_of(last - 1), name, $sformatf(
                        "TIMER_LO %0d, expected %0d", data, env.timer_of(last - 1)));
      env.expect_reg(A_TIMER_HI, 0, "TIMER_HI");
      env.wait_cycles(urand(0, 20));
    end

    // Read and write every RW register
    sgi_report::info(name, "read/write");
    foreach (gregs[i]) begin
      if (gregs[i].rw_mask == 0) continue;
      repeat (3) begin
        bit [31:0] value = legal_value(gregs[i].offset, 1, gregs[i].rw_mask);
        env.wr(13'(gregs[i].offset), value);
        env.expect_reg(13'(gregs[i].offset), value, gregs[i].name);
      end
      // SIZE_LOG2 0 of the reset value cannot be written back
      if (gregs[i].offset == 8'h38) env.wr(A_LOG_CTRL, 32'h0000_0400);
      else env.wr(13'(gregs[i].offset), gregs[i].reset_value);
    end
    for (int c = 0; c < NCH; c++) begin
      foreach (cregs[i]) begin
        bit [31:0] value;
        if (cregs[i].rw_mask == 0) continue;
        value = legal_value(cregs[i].offset, 0, cregs[i].rw_mask);
        env.chan_wr(c, cregs[i].offset, value);
        env.expect_reg(chan_addr(c, cregs[i].offset), value, $sformatf("ch%0d %s", c, cregs[i].name
                       ));
        env.chan_wr(c, cregs[i].offset, cregs[i].reset_value);
      end
      env.chan_wr(c, R_MISSED_COUNT, $urandom());
      env.expect_reg(chan_addr(c, R_MISSED_COUNT), 0, "MISSED_COUNT after a write");
    end

    // Read-only registers ignore writes
    sgi_report::info(name, "read-only registers");
    foreach (gregs[i]) begin
      if (gregs[i].rw_mask != 0 || gregs[i].offset inside {8'h44, 8'h54}) continue;
      env.wr(13'(gregs[i].offset), $urandom());
      env.expect_reg(13'(gregs[i].offset), gregs[i].reset_value, {gregs[i].name, " after a write"});
    end
    env.wr(A_TIMER_HI, 32'hFFFF_FFFF);
    env.expect_reg(A_TIMER_HI, 0, "TIMER_HI after a write");
    foreach (cregs[i]) begin
      if (cregs[i].rw_mask != 0 || cregs[i].offset inside {R_CTRL, R_CAUSE, R_MISSED_COUNT})
        continue;
      env.chan_wr(other, cregs[i].offset, $urandom());
      env.expect_reg(chan_addr(other, cregs[i].offset), cregs[i].reset_value, {
                     cregs[i].name, " after a write"});
    end

    // Addresses outside the map
    sgi_report::info(name, "refused addresses");
    begin
      bit [12:0] bad[$];
      bad = '{
          13'h024,
          13'h028,
          13'h02C,
          13'h058,
          13'h0FC,
          13'(urand('h16, 'h3F) * 4),
          13'h001,
          13'h00A,
          13'h103,
          chan_addr(0, 8'h88),
          chan_addr(NCH - 1, 8'hFC),
          chan_addr(urand(0, NCH - 1), 8'(urand('h22, 'h3F) * 4))
      };
      for (int page = NCH + 1; page < 32; page++)
      bad.push_back(13'(page * 'h100 + urand(0, 63) * 4));
      foreach (bad[i]) begin
        env.read(bad[i], data, 1);
        env.wr(bad[i], $urandom(), 1);
      end
    end

    // Write strobes not all ones
    env.write(A_BUDGET, 32'h123, 1, last, 4'b0111);
    env.write(A_PREP_LEAD, 32'h5, 1, last, 4'b0000);
    env.write(chan_addr(other, R_PERIOD), 32'h77, 1, last, 4'b1110);
    env.expect_reg(A_BUDGET, 32'hFFF, "BUDGET after a refused write");
    env.expect_reg(A_PREP_LEAD, 32'h1000, "PREP_LEAD after a refused write");
    env.expect_reg(chan_addr(other, R_PERIOD), 0, "PERIOD after a refused write");

    // Field ranges
    env.chan_wr(other, R_START_LEVEL, TB_START_LEVEL_MAX + 1, 1);
    env.chan_wr(other, R_START_LEVEL, 63, 1);
    env.expect_reg(chan_addr(other, R_START_LEVEL), 24, "START_LEVEL after refused writes");
    env.chan_wr(other, R_START_LEVEL, TB_START_LEVEL_MAX);
    env.chan_wr(other, R_START_LEVEL, 24);
    env.wr(A_LOG_CTRL, 32'h0000_0301, 1);
    env.wr(A_LOG_CTRL, 32'h0000_1500, 1);
    env.wr(A_LOG_CTRL, 32'h0000_0000, 1);
    env.expect_reg(A_LOG_CTRL, 32'h400, "LOG_CTRL after refused sizes");
    env.wr(A_LOG_CTRL, 32'h0000_1400);
    env.wr(A_LOG_CTRL, 32'h0000_0400);
    env.expect_reg(A_LOG_CTRL, 32'h400, "LOG_CTRL");
    env.wr(A_LOG_CTRL, 0, 1);
    env.wr(A_LOG_CTRL, 32'h0000_0800);

    // A channel held in PREP by a slow PRM
    sgi_report::info(name, $sformatf("ch%0d held in PREP", busy));
    env.wr(A_HS_TIMEOUT, 32'hFF_FFFF);
    env.agent[busy].quiesce.rise_min = 2500;
    env.agent[busy].quiesce.rise_max = 2500;
    begin
      sgi_job job = new_job("busy", busy, end_only(), 40'h10_0000, 0);
      job.weight = 'h40;
      job.expect_outcome = OC_ABORTED;
      job.expect_cause = CA_HOST_ABORT;
      job.cause_en = 16'h0002;
      env.start_job(job);
      env.wait_state(busy, ST_PREP, 200);
      env.expect_reg(A_ADMITTED, 'h40, "ADMITTED with one job in PREP");
      env.wr(A_BUDGET, 'h3F, 1);
      env.expect_reg(A_BUDGET, 'hFFF, "BUDGET after a refused write below ADMITTED");
      env.wr(A_BUDGET, 'h40);
      env.expect_reg(A_BUDGET, 'h40, "BUDGET equal to ADMITTED");
      env.wr(A_BUDGET, 'hFFF);
      foreach (cregs[i]) begin
        if (!(cregs[i].offset inside {R_PROG_BASE_LO, R_PROG_BASE_HI, R_PROG_LEN, R_MODE, R_POWER,
                                        R_START_TIME_LO, R_START_TIME_HI, R_PERIOD, R_START_LEVEL,
                                        R_LOG_CAP, R_PROG_CRC, R_VERIFY_LEAD})) begin
          continue;
        end
        env.chan_rd(busy, cregs[i].offset, data);
        env.chan_wr(busy, cregs[i].offset, ~data & cregs[i].rw_mask, 1);
        env.expect_reg(chan_addr(busy, cregs[i].offset), data, {
                       cregs[i].name, " after a refused write"});
        env.chan_wr(other, cregs[i].offset, cregs[i].reset_value);
      end
      env.chan_wr(busy, R_CTRL, CTRL_START, 1);
      env.chan_wr(busy, R_CTRL, CTRL_START | CTRL_ABORT | CTRL_TIMED_EN, 1);
      env.expect_reg(chan_addr(busy, R_CTRL), 0, "CTRL after a refused START");
      env.wr(A_LOG_BASE_LO, 32'h1000, 1);
      env.wr(A_LOG_BASE_HI, 32'h1, 1);
      env.wr(A_LOG_CTRL, 32'h0000_0401, 1);
      env.expect_reg(A_LOG_CTRL, 32'h800, "LOG_CTRL after a refused write");
      env.expect_reg(A_LOG_BASE_LO, 0, "LOG_BASE_LO after a refused write");
      begin
        int state;
        env.chan_state(busy, state);
        sgi_report::check(state == ST_PREP, name, $sformatf(
                          "ch%0d left PREP (%s) after refused writes", busy, state_name(state)));
      end
      env.abort_job(job);
      env.wait_job(job, 10000);
      env.check_job(job);
      env.expect_reg(A_ADMITTED, 0, "ADMITTED after the abort");
      env.chan_wr(busy, R_CAUSE_EN, 0);
      env.clear_cause(busy);
      env.agent[busy].quiesce.rise_min = 1;
      env.agent[busy].quiesce.rise_max = 8;
    end
    env.wr(A_HS_TIMEOUT, 32'h4000);

    // Weight above BUDGET: dropped, then W1C and the interrupt
    sgi_report::info(name, "CAUSE, CAUSE_EN and irq");
    begin
      sgi_job job = new_job("weight", other, end_only(), 40'h20_0000, 0);
      longint wen;
      longint wclr;
      env.wr(A_BUDGET, 'h10);
      job.weight = 'h20;
      job.expect_cause = CA_WEIGHT_ERROR;
      job.skip_pins = 1;
      env.start_job(job);
      env.wait_job(job, 1000);
      env.check_job(job);
      env.expect_reg(chan_addr(other, R_CAUSE), 32'h8, "CAUSE after a weight drop");
      env.expect_reg(A_IRQ_STATUS, 0, "IRQ_STATUS with CAUSE_EN clear");
      sgi_report::check(env.apb_vif.irq === 1'b0, name, "irq_o high with CAUSE_EN clear");
      env.write(chan_addr(other, R_CAUSE_EN), 32'h8, 0, wen);
      env.wait_cycles(3);
      sgi_report::check(env.irq_at(wen + 1) == 0 && env.irq_at(wen + 2) == 1, name, $sformatf(
                        "irq_o %b%b%b in the three cycles after enabling, expected 011",
                        env.irq_at(
                            wen + 1
                        ),
                        env.irq_at(
                            wen + 2
                        ),
                        env.irq_at(
                            wen + 3
                        )
                        ));
      env.expect_reg(A_IRQ_STATUS, 32'(1) << other, "IRQ_STATUS with one enabled cause");
      env.chan_wr(other, R_CAUSE, 32'hFFF7);
      env.expect_reg(chan_addr(other, R_CAUSE), 32'h8, "CAUSE after clearing other bits");
      env.write(chan_addr(other, R_CAUSE), 32'h8, 0, wclr);
      env.wait_cycles(3);
      sgi_report::check(env.irq_at(wclr + 1) == 1 && env.irq_at(wclr + 2) == 0, name, $sformatf(
                        "irq_o %b%b%b in the three cycles after W1C, expected 100",
                        env.irq_at(
                            wclr + 1
                        ),
                        env.irq_at(
                            wclr + 2
                        ),
                        env.irq_at(
                            wclr + 3
                        )
                        ));
      env.expect_reg(chan_addr(other, R_CAUSE), 0, "CAUSE after W1C");
      env.expect_reg(A_IRQ_STATUS, 0, "IRQ_STATUS after W1C");
      env.chan_wr(other, R_CAUSE_EN, 0);
      env.wr(A_BUDGET, 'hFFF);
    end

    // A job that only ends: DONE and the interrupt in the cycle after posting
    begin
      sgi_job job = new_job("end_only", other, end_only(8), 40'h30_0000, 0);
      job.cause_en = 16'h0001;
      env.start_job(job);
      env.wait_job(job, 5000);
      env.check_job(job);
      require(job.post_cycle > 0, "DONE posted after the PRM release");
      env.chan_wr(other, R_CAUSE, 32'hFFFF);
      env.chan_wr(other, R_CAUSE_EN, 0);
    end

    // ABORT in IDLE clears TIMED_EN; START with ABORT ends at once
    begin
      sgi_job job = new_job("start_abort", other, end_only(), 40'h40_0000, 0);
      longint last_write;
      env.chan_wr(other, R_START_TIME_LO, 32'hFFFF_FFFF);
      env.chan_wr(other, R_START_TIME_HI, 32'hFFFF_FFFF);
      env.chan_wr(other, R_CTRL, CTRL_TIMED_EN | CTRL_PERIODIC);
      env.expect_reg(chan_addr(other, R_CTRL), CTRL_TIMED_EN | CTRL_PERIODIC, "CTRL timed");
      env.chan_wr(other, R_CTRL, CTRL_ABORT | CTRL_PERIODIC);
      env.expect_reg(chan_addr(other, R_CTRL), CTRL_PERIODIC, "CTRL after ABORT in IDLE");
      env.chan_wr(other, R_CTRL, 0);
      env.chan_wr(other, R_START_TIME_LO, 0);
      env.chan_wr(other, R_START_TIME_HI, 0);
      env.setup_job(job);
      env.clear_cause(other);
      env.arm_job(job);
      env.write(chan_addr(other, R_CTRL), CTRL_START | CTRL_ABORT, 0, last_write);
      job.start_cycle = last_write;
      job.abort_cycle = last_write;
      job.expect_cause = CA_HOST_ABORT;
      job.skip_pins = 1;
      env.wait_job(job, 1000);
      env.check_job(job);
      sgi_report::check(job.end_stamp inside {64'(env.timer_of(last_write + 1)), 64'(env.timer_of(
                        last_write + 2))}, name, $sformatf(
                        "END_STAMP %0d of START with ABORT, expected %0d or one later",
                        job.end_stamp,
                        env.timer_of(
                            last_write + 1
                        )
                        ));
    end
    require(env.apb.timing_checked > 1000, "one-wait-state timing on every transfer");
    require(env.jobs_checked == 4, "four jobs checked");
  endtask
endclass
