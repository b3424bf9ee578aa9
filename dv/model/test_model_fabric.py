"""Fabric model framing checks"""

from cell_codec import CELL_MCAST, CELL_UNICAST, IDLE_WORDS, Cell
from clos_fabric import ClosFabric
from system_config import SystemConfig

ADAPTER, LINK = 0, 3


def fabric():
    model = ClosFabric(SystemConfig(system_size=4), seed="framing", rtl_adapters=(ADAPTER,))
    model.record_paths()
    return model


def data_words(cell_type=CELL_UNICAST, seq=5):
    payload = bytes(range(200))
    cell = Cell(cell_type=cell_type, source=ADAPTER, dest=1, tclass=2, seq=seq, sop=1, eop=1,
                length=len(payload), payload=payload).seal()
    return cell.words(fc=0)


def send(model, word, ctrl, now):
    """One word on LINK and idle words on every other link."""
    data = 0
    mask = 0
    for link in range(model.links):
        data |= (word if link == LINK else IDLE_WORDS[0]) << (128 * link)
        mask |= (ctrl if link == LINK else 1) << link
    model.rtl_tx(ADAPTER, data, mask, now)


def send_cut(model, words, sent, start=100):
    """Send the header and sent payload words, then idle words."""
    now = start
    for index, word in enumerate(words[:1 + sent]):
        send(model, word, int(index == 0), now)
        now += 1
    model.rtl_idle(ADAPTER, (1 << model.links) - 1, 0, now)
    return now


def cut_paths(model):
    return [path for paths in model.paths.values() for path in paths if path.cut]


def test_idle_inside_cell_on_up_link_fails():
    model = fabric()
    send_cut(model, data_words(), 4)
    print(model.errors)
    assert len(model.errors) == 1 and "idle word inside a cell" in model.errors[0]
    assert cut_paths(model) == []


def test_cut_after_adapter_takes_link_down():
    model = fabric()
    model.adapter_link_down(ADAPTER, LINK, 102, 500)
    words = data_words(CELL_MCAST)
    cut_at = send_cut(model, words, 4)
    print(model.errors, model.stats)
    assert model.errors == []
    [path] = cut_paths(model)
    assert path.lost == [("cut", ADAPTER, LINK, cut_at)]
    assert path.sent == 100 and path.cell.payload == bytes(range(64))


def test_cut_before_the_down_indication_fails():
    model = fabric()
    model.adapter_link_down(ADAPTER, LINK, 200, 500)
    send_cut(model, data_words(), 4)
    print(model.errors)
    assert len(model.errors) == 1 and cut_paths(model) == []


def test_header_inside_cell_fails_while_adapter_link_down():
    model = fabric()
    model.adapter_link_down(ADAPTER, LINK, 0, 500)
    words = data_words()
    for index, word in enumerate(words[:3] + data_words(seq=6)):
        send(model, word, int(index in (0, 3)), 100 + index)
    print(model.errors)
    assert len(model.errors) == 1 and "control word inside a cell" in model.errors[0]


def test_cut_on_failed_link_is_recorded():
    model = fabric()
    words = data_words()
    for index, word in enumerate(words[:3]):
        send(model, word, int(index == 0), 100 + index)
    model.fail_link(ADAPTER, LINK, line="pcs", now=103)
    send(model, words[3], 0, 103)
    model.rtl_idle(ADAPTER, (1 << model.links) - 1, 0, 104)
    print(model.errors, model.stats)
    assert model.errors == []
    [path] = cut_paths(model)
    assert path.lost == [("cut", ADAPTER, LINK, 104)]
    assert path.cell.payload == bytes(range(48))
