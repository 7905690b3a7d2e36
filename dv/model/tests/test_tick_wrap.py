from lfg_model.meas import EpochGrid, StateImage, propagate
from lfg_model.ring import TICK_MASK

WRAP = 1 << 48


def test_grid_ticks_wrap():
    grid = EpochGrid(first=WRAP - 50_000, period=40_920, frac=0x8000_0000)
    assert grid.ticks(3) == [WRAP - 50_000, WRAP - 9_080, 31_841]
    assert grid.tick(2) == 31_841


def test_first_epoch_across_the_wrap():
    grid = EpochGrid(first=WRAP - 50_000, period=40_920)
    assert grid.first_at_or_after(WRAP - 60_000) == 0
    assert grid.first_at_or_after(WRAP - 20_000) == 1
    assert grid.first_at_or_after(1_000) == 2
    assert grid.first_at_or_after(31_840) == 2
    assert grid.first_at_or_after(31_841) == 3


def test_propagation_across_the_wrap():
    image = StateImage(t_src=WRAP - 1_000, car_phase=0, car_cycles=0, chip=0, code_frac=0, period=0, sec=0,
                       car_fw=1 << 20, code_fw=1 << 30)
    moved = propagate(image, 2)
    distance = 2 * 512 + 1_000
    assert moved.car_phase == (distance << 20) & 0xFFFF_FFFF
    assert moved.car_cycles == (distance << 20) >> 32
    assert moved.advance == (distance << 30) >> 32
    assert propagate(image, (WRAP - 2_000) >> 9) is None
    assert TICK_MASK == WRAP - 1
