"""Short top-level runs for a gate netlist, driven and checked at the ports only."""

import cocotb

import tjw_http as http
import tjw_regs as regs
from tjw_env import TjwEnv


# A gate netlist runs some thousand times slower than the RTL, so these leave out the dictionary
# image load (twelve thousand bus beats) that the smoke tests begin with.
@cocotb.test()
async def test_get_without_dictionary(dut):
    env = TjwEnv(dut, seed=11)
    await env.start()
    env.send(env.flow_beats(0x2A1, http.get(b"/index.html?user=admin&id=42")))
    await env.drain()
    await env.check_counters()
    env.check()


@cocotb.test()
async def test_registers(dut):
    env = TjwEnv(dut, seed=16)
    await env.start()
    for address in (regs.ID, regs.STATUS, regs.DICT_ACTIVE, regs.DICT_VALID, regs.IRQ_STATUS, regs.SECTION_MASK):
        await env.reg_read(address)
    await env.reg_write(regs.MIN_TOKEN_LEN, 3)
    await env.reg_read(regs.MIN_TOKEN_LEN)
    env.check()
