from bittrue.regs import RESET, RegisterFile


def test_fe_ctrl_reset_gives_the_wider_lock_window():
    assert RegisterFile().fe().lock_window == 24
    assert RESET[0x020] == 0x1860_8223


def test_idle_only_settings_refused_while_the_beam_runs():
    regs = RegisterFile()
    regs.write(0x008, 0x100)
    for address in (0x060, 0x068, 0x0C0, 0x0C4, 0x0C8, 0x0CC):
        before = regs.g(address)
        assert regs.write(address, before ^ 1) == ("refused",)
        assert regs.write(address, before) == ("refused",)
        assert regs.g(address) == before


def test_idle_only_settings_taken_between_ctrl_writes():
    regs = RegisterFile()
    regs.write(0x008, 0x000)
    assert regs.write(0x060, 0x0002_0054) is None
    regs.write(0x008, 0x100)
    target = regs.target()
    assert (target.tap_a, target.tap_b) == (4, 5)
    assert regs.write(0x060, 0x0002_0043) == ("refused",)


def test_idle_only_settings_refused_while_calibration_is_busy():
    regs = RegisterFile()
    regs.write(0x008, 0x000)
    regs.cal_busy = 1
    assert regs.write(0x0CC, 0x80) == ("refused",)
    assert regs.frame().frame_beats == 0x40
    regs.cal_busy = 0
    assert regs.write(0x0CC, 0x80) is None
    assert regs.frame().frame_beats == 0x80


def test_unbuilt_beam_enable_does_not_refuse():
    regs = RegisterFile(built_beams=1)
    regs.write(0x008, 0x200)
    assert regs.write(0x0C4, 0xFFFF_0000) is None
    regs = RegisterFile(built_beams=4)
    regs.write(0x008, 0x800)
    assert regs.refused(0x0C4) is True


def test_loop_settings_stay_writable_while_the_beam_runs():
    regs = RegisterFile()
    regs.write(0x008, 0x100)
    assert regs.write(0x064, 0) is None
    assert regs.lms().lms_en == 0


def test_every_beam_idle_after_reset():
    for beam in range(4):
        regs = RegisterFile(beam, 4)
        assert regs.g(0x008) == 0
        assert regs.beam_enable == 0
        assert regs.write(0x0C0, 0xF000_FFF0) is None
        regs.write(0x008, 0x0F00)
        assert regs.beam_enable == 1
    regs = RegisterFile(2, 4)
    regs.write(0x008, 0x0B00)
    assert regs.beam_enable == 0
    assert RegisterFile().g(0x008) == 0


def test_beam_window_writes_reach_their_own_beam_only():
    one, three = RegisterFile(1, 4), RegisterFile(3, 4)
    for regs in (one, three):
        assert regs.write(0x4010, 0x1090) is None
        assert regs.write(0x4014, 0x0C01) == (("swap", 12) if regs is three else None)
        assert regs.write(0x4104, 0x3F0) == (("shadow", 1, 0x3F0, 0xF) if regs is three else None)
    assert one.fe_init() == (0x80, 0)
    assert three.fe_init() == (0x90, 0x10)


def test_strobes_select_the_bytes_written():
    regs = RegisterFile(0, 4)
    regs.write(0x1010, 0x0000_2233, 0x2)
    assert regs.fe_init() == (0x80, 0x22)
    regs.write(0x020, 0xFFFF_FF00, 0x8)
    assert regs.fe().lock_window == 0xFF
    assert regs.fe().agc_target == 0x60
    regs.write(0x008, 0x0000_0F00, 0x2)
    regs.write(0x008, 0x0000_0001, 0x1)
    assert (regs.mode, regs.g(0x008)) == (1, 0x0F01)


def test_swap_bit_needs_its_strobe_and_keeps_the_stored_code():
    regs = RegisterFile(0, 4)
    assert regs.write(0x1014, 0x0000_0E01, 0x2) is None
    assert regs.beam_regs[0x014] == 0x0E00
    assert regs.write(0x1014, 0x0000_0501, 0x1) == ("swap", 14)
    assert regs.write(0x1014, 0x0000_0301, 0x3) == ("swap", 3)


def test_no_signal_levels_reset_to_128_and_160():
    fe = RegisterFile().fe()
    assert RESET[0x034] == 0x0000_5040
    assert (2 * fe.quiet_set, 2 * fe.quiet_clear) == (128, 160)


def test_no_signal_levels_held_while_the_beam_runs():
    regs = RegisterFile()
    regs.write(0x008, 0x100)
    assert regs.write(0x034, 0x0000_6050) == ("refused",)
    assert regs.write(0x034, 0x0000_0000, 0x2) == ("refused",)
    assert regs.g(0x034) == 0x0000_5040
    regs.write(0x008, 0x000)
    assert regs.write(0x034, 0x0000_6050, 0x1) is None
    fe = regs.fe()
    assert (fe.quiet_set, fe.quiet_clear) == (0x50, 0x50)
    assert regs.write(0x034, 0xFFFF_A0B4) is None
    fe = regs.fe()
    assert (fe.quiet_set, fe.quiet_clear) == (0xB4, 0xA0)
