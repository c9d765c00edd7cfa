# Target 4 for lossless frames whose last byte opens a new cell, against the picks of busy ports

import pytest

from test_idle_ports import OPEN_CELL_PACINGS, OPEN_CELL_SIZES, within_load
from test_latency_random import TWIN_BANKS, pick_collision_twin
from test_targets import pick_collision

# A sample of the source rotation keeps the run time down: the lowest and highest port and
# the source of the twin collision
OPEN_CELL_SOURCES = (0, 5, 9)


@pytest.mark.parametrize("source", OPEN_CELL_SOURCES)
@pytest.mark.parametrize("size", OPEN_CELL_SIZES)
@pytest.mark.parametrize("pacing", OPEN_CELL_PACINGS)
def test_idle_port_pick_collision_open_cell(bench, pacing, size, source):
    within_load(bench, f"target4_pick_collision_{size}_{pacing}_src{source}", pacing)
    pick_collision(bench, source, pacing=pacing, size=size)


@pytest.mark.parametrize("source", OPEN_CELL_SOURCES)
@pytest.mark.parametrize("first_bank", [0, 1])
@pytest.mark.parametrize("size", OPEN_CELL_SIZES)
@pytest.mark.parametrize("pacing", OPEN_CELL_PACINGS)
def test_idle_port_pick_collision_open_cell_one_bank(bench, pacing, size, first_bank, source):
    within_load(bench, f"target4_pick_collision_one_bank{first_bank}_{size}_{pacing}_src{source}",
                pacing)
    pick_collision(bench, source, first_bank, pacing, size)


@pytest.mark.parametrize("mode,first_bank", TWIN_BANKS)
@pytest.mark.parametrize("size", OPEN_CELL_SIZES)
@pytest.mark.parametrize("pacing", OPEN_CELL_PACINGS)
def test_idle_port_pick_collision_twin_open_cell(bench, pacing, size, mode, first_bank):
    within_load(bench, f"target4_pick_collision_twin_{mode}_bank{first_bank}_{size}_{pacing}",
                pacing)
    pick_collision_twin(bench, pacing, mode, first_bank, size)
