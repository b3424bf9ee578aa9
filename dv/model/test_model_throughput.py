"""Port throughput model self-tests"""

import pytest

from port_throughput import PortModel, Stream, fill, line_bytes, shaped_bytes, shaper_rate


@pytest.mark.parametrize("line", [19.6, 40.0, line_bytes(), 235.2, 256.0])
def test_shaper_rate_covers_line(line):
    rate = shaper_rate(line)
    assert line <= shaped_bytes(rate) < line + 2048 / 65536


def test_shaper_rate_of_full_adapter():
    assert shaper_rate(256.0) == 8192
    assert shaper_rate(line_bytes(4)) == 628


def test_fill_caps_and_weights():
    shares = fill({"a": 10.0, "b": 100.0, "c": 100.0}, {"a": 1, "b": 1, "c": 3}, 90.0)
    assert shares["a"] == pytest.approx(10.0)
    assert shares["b"] == pytest.approx(20.0)
    assert shares["c"] == pytest.approx(60.0)


def test_port_carries_load_within_rate():
    line = line_bytes()
    streams = [Stream(source, 2, 200, line / 3) for source in range(3)]
    model = PortModel(line, streams)
    assert sum(model.shares().values()) == pytest.approx(line)
    assert model.expected_bytes(1000) == pytest.approx(line * 1000)


def test_overloaded_port_shares_by_class_weight():
    line = 40.0
    streams = [Stream(0, 0, 1000, 40.0), Stream(1, 1, 1000, 40.0), Stream(2, 1, 200, 1.0)]
    weights = [3, 1, 1, 1, 1, 1, 1, 1]
    shares = PortModel(line, streams, weights=weights).shares()
    port = shaped_bytes(shaper_rate(line))
    assert shares[(0, 0)] == pytest.approx(0.75 * port)
    assert shares[(2, 1)] == pytest.approx(1.0)
    assert shares[(1, 1)] == pytest.approx(0.25 * port - 1.0)


def test_window_covers_edge_allowance():
    line = line_bytes()
    model = PortModel(line, [Stream(0, 2, 200, line)])
    window = model.window(0.01)
    assert model.edge_allowance() <= 0.005 * model.port_bytes * window
    assert model.edge_allowance() > 0.005 * model.port_bytes * (window - 1)
