# =============================================================================
# test_smoke.py : first write and read on every port
# =============================================================================

import cocotb

from pdm_tb.env import TopEnv, beats_from_bytes


@cocotb.test()
async def smoke_all_ports(dut):
    env = TopEnv(dut)
    await env.bring_up(watchdog=60_000)
    rng = env.rng

    for port in range(4):
        for channel in range(2):
            address = 0x0001_0000 * (port + 1) + 0x40 * channel
            data = rng.randbytes(64)
            write = await env.ports[port].write(address, beats_from_bytes(address, data),
                                                awid=port)
            assert write.resp == 0, f"port {port}: BRESP {write.resp}"
            reader = env.ports[(port + 1) % 4]
            read = await reader.read(address, 3, arid=channel)
            assert read.bytes() == data, (
                f"port {port} channel {channel}: read back {read.bytes().hex()} "
                f"expected {data.hex()}")

    await env.finish()


@cocotb.test()
async def smoke_axi_master(dut):
    env = TopEnv(dut, bfm="master")
    await env.bring_up(watchdog=60_000)
    rng = env.rng

    for port, master in enumerate(env.masters):
        for channel in range(2):
            address = 0x0020_0000 + 0x1000 * port + 0x40 * channel + 3
            data = rng.randbytes(100)
            await master.write(address, data)
            other = env.masters[(port + 2) % 4]
            result = await other.read(address, len(data))
            assert result.data == data, (
                f"port {port}: {result.data.hex()} expected {data.hex()}")

    await env.finish(drain=False)
