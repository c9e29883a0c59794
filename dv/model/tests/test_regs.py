from bittrue.regs import RESET, RegisterFile


def test_fe_ctrl_reset_gives_the_wider_lock_window():
    assert RegisterFile().fe().lock_window == 24
    assert RESET[0x020] == 0x1860_8223


def test_idle_only_settings_refused_while_the_beam_runs():
    regs = RegisterFile()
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
    assert RegisterFile(built_beams=4).refused(0x0C4) is True


def test_loop_settings_stay_writable_while_the_beam_runs():
    regs = RegisterFile()
    assert regs.write(0x064, 0) is None
    assert regs.lms().lms_en == 0
