class cfi_test_malformed extends cfi_test_base;

  // one faulty group per frame, the good ones around it as the position asks
  task frame_with(cfi_cfg_t cfg, int bad_slot, cfi_group_kind_e kind, int position);
    for (int slot = 0; slot < int'(cfg.groups); slot++) begin
      if (slot == bad_slot) send_group(cfg, kind, position);
      else send_group(cfg, GroupGood);
    end
  endtask

  task body();
    cfi_cfg_t cfg;
    string where;
    int size;
    int firing;
    int last_firing;
    cfg = cfi_tb_cfg::fixed(4, 1, 16, 2, 3, 3, 2);
    firing = int'(cfg.gates) * int'(cfg.beams);
    size = int'(cfg.ensemble) * firing;
    last_firing = (int'(cfg.ensemble) - 1) * firing;
    if (!$value$plusargs("where=%s", where)) where = "first";
    env.setup(cfg);
    env.send(cfi_tb_source::stray(5));
    case (where)
      // first beats of slot 0
      "first": begin
        frame_with(cfg, 0, GroupEarlyFiring, 1);
        frame_with(cfg, 0, GroupMissingFiring, firing);
        frame_with(cfg, 0, GroupCutShort, 1);
        frame_with(cfg, 0, GroupEarlyFiring, firing + 1);
      end
      // last beat of a middle slot
      "last": begin
        frame_with(cfg, 1, GroupEarlyFiring, size - 1);
        frame_with(cfg, 1, GroupMissingFiring, last_firing);
        frame_with(cfg, 1, GroupCutShort, size - 1);
        frame_with(cfg, 1, GroupEarlyFiring, last_firing + 1);
      end
      // first beats after the bank handover from a good group
      "handover": begin
        frame_with(cfg, 1, GroupEarlyFiring, 1);
        frame_with(cfg, 1, GroupCutShort, 1);
        frame_with(cfg, 1, GroupMissingFiring, firing);
        frame_with(cfg, 2, GroupCutShort, 2);
      end
      // last slot, the next frame starting right behind it
      "last_slot": begin
        frame_with(cfg, 2, GroupCutShort, size / 2);
        frame_with(cfg, 2, GroupEarlyFiring, size - 1);
        frame_with(cfg, 2, GroupMissingFiring, firing);
        frame_with(cfg, 2, GroupCutShort, size - 1);
      end
      default: error($sformatf("unknown position %s", where));
    endcase
    frame_with(cfg, -1, GroupGood, 0);
    env.wait_drained();
    expect_records(3 * int'(cfg.beams) * int'(cfg.gates));
    if (env.model.counters[CountDropped] != 4) error("stimulus did not drop four groups");
  endtask

endclass
