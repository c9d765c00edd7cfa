# Target 4 for lossless frames whose last byte opens a new cell, against the picks of busy ports

import pytest

from test_idle_ports import OPEN_CELL_PACINGS, OPEN_CELL_SIZES
from test_latency_random import TWIN_BANKS, pick_collision_twin
from test_targets import COLLISION_SOURCES, pick_collision


@pytest.mark.parametrize("source", COLLISION_SOURCES)
@pytest.mark.parametrize("size", OPEN_CELL_SIZES)
@pytest.mark.parametrize("pacing", OPEN_CELL_PACINGS)
def test_idle_port_pick_collision_open_cell(bench, pacing, size, source):
    pick_collision(bench, source, pacing=pacing, size=size)


@pytest.mark.parametrize("source", COLLISION_SOURCES)
@pytest.mark.parametrize("first_bank", [0, 1])
@pytest.mark.parametrize("size", OPEN_CELL_SIZES)
@pytest.mark.parametrize("pacing", OPEN_CELL_PACINGS)
def test_idle_port_pick_collision_open_cell_one_bank(bench, pacing, size, first_bank, source):
    pick_collision(bench, source, first_bank, pacing, size)


@pytest.mark.parametrize("mode,first_bank", TWIN_BANKS)
@pytest.mark.parametrize("size", OPEN_CELL_SIZES)
@pytest.mark.parametrize("pacing", OPEN_CELL_PACINGS)
def test_idle_port_pick_collision_twin_open_cell(bench, pacing, size, mode, first_bank):
    pick_collision_twin(bench, pacing, mode, first_bank, size)
