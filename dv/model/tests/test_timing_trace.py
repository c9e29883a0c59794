import numpy as np

import timing_trace


def write_trace(path, rows):
    path.write_text("".join(f"{cycle} {address:04x} {data:08x} f\n" for cycle, address, data in rows))


def read_trace(path):
    return [(int(c), int(a, 16), int(d, 16)) for c, a, d, _ in
            (line.split() for line in path.read_text().splitlines())]


def test_only_the_named_fields_change(tmp_path):
    source, copy = tmp_path / "regs.trace", tmp_path / "copy.trace"
    write_trace(source, [(49, 0x044, 0x0E09_0602), (76, 0x048, 0x0DA0_8006),
                         (103, 0x04C, 0x0090_07A0), (130, 0x008, 0)])
    timing_trace.replace_fields(source, {"ki_acq_shift": 10, "fd_win_shift": 7}, copy)
    assert read_trace(copy) == [(49, 0x044, 0x0E0A_0602), (76, 0x048, 0x0DA0_8007),
                                (103, 0x04C, 0x0090_07A0), (130, 0x008, 0)]


def test_an_unwritten_register_is_written_from_its_reset_value(tmp_path):
    source, copy = tmp_path / "regs.trace", tmp_path / "copy.trace"
    write_trace(source, [(10, 0x008, 0), (49, 0x044, 0x0E09_0602)])
    timing_trace.replace_fields(source, {"pd_amp_thr": 12}, copy)
    assert read_trace(copy) == [(10, 0x008, 0), (49, 0x040, 0x000C_0003),
                                (49, 0x044, 0x0E09_0602)]


def test_slips_are_whole_bit_steps_of_the_offset():
    rng = np.random.default_rng(5)
    offset = 150.0 + rng.normal(0.0, 0.2, 3000)
    offset[1000:] += 1.0
    offset[2000:] -= 1.0
    positions = np.arange(3000) + offset
    found = timing_trace.slips_of(positions, 0)
    assert [step for _, step in found] == [1, -1]
    assert abs(found[0][0] - 1151) <= 3 and abs(found[1][0] - 2150) <= 3


def test_phase_noise_alone_is_no_slip():
    rng = np.random.default_rng(6)
    positions = np.arange(3000) + 40.0 + rng.normal(0.0, 0.2, 3000)
    assert timing_trace.slips_of(positions, 0) == []
