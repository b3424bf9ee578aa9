import cocotb
from cocotb.triggers import RisingEdge
import mesh_tests
from mesh_tests import *  # noqa

async def probe(env):
    dut = env.dut
    b = dut.u_b
    while True:
        await RisingEdge(dut.clk)
        if not env.tracing:
            continue
        for name, sig_v, sig_r in (("lrx", None, None), ("rx_data", b.rx_data.valid, b.rx_data.ready), ("rdesc", b.rdesc.valid, b.rdesc.ready), ("rel", b.rel.valid, b.rel.ready)):
            if sig_v is None:
                v = b.lrx.valid.value.to_unsigned()
                if v:
                    env.log.info("probe %d lrx.valid %#x", env.cycle, v)
                continue
            if sig_v.value and sig_r.value:
                env.log.info("probe %d %s", env.cycle, name)

@cocotb.test()
async def latency_probe(dut):
    env = await setup(dut, "latency_probe", 40000)
    cocotb.start_soon(probe(env))
    for size, port, tclass in ((1500, 3, 6),):
        await measure_latency(env, size, port, tclass)
    for c in env.cell_ends:
        env.log.info("end %s", c)
