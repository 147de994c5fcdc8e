"""Image option words on the loader, the BIGRAMS counter and the ID."""

import cocotb
from cocotbext.axi import AxiBurstType

import tjw_regs as regs
import tjw_traffic as traffic
from tjw_env import TjwEnv

OPTION = 0x18048
ID_BIGRAMS = regs.ID_VALUE
BIGRAMS = 43

# Option words that name only the BODY section, so the GET requests sent here form no bigram
BODY_MIN2 = 0x0210
BODY_MIN3 = 0x0310
BODY_MIN4 = 0x0410


def beat(value):
    return (value & (1 << 64) - 1).to_bytes(8, "little")


def option_word(dut, image):
    return (int(dut.cfg_bigram.value) >> (16 * image)) & 0xFFFF


async def expect_words(env, word0, word1, what):
    # The option beat is the burst's last, and it may reach its register a few cycles after the response
    await env.wait_cycles(4)
    seen = (option_word(env.dut, 0), option_word(env.dut, 1))
    assert seen == (word0, word1), f"{what}: option words {seen[0]:#06x} {seen[1]:#06x}, " \
        f"expected {word0:#06x} {word1:#06x}"


async def write_option(env, image, value, expect_resp):
    # These bursts are judged from the specification here, apart from the model
    resp = await env.dict_write(regs.image_base(image) + OPTION, beat(value), model=False,
                                expect_resp=expect_resp)
    assert resp == expect_resp, f"option word of image {image}: bresp {resp}, expected {expect_resp}"


@cocotb.test()
async def test_id_range_and_counter(dut):
    """ID, OKAY at 0x18048 and SLVERR from 0x18058 on, bits 63:16 ignored, BIGRAMS at 0."""
    env = TjwEnv(dut, seed=71)
    await env.start()
    assert await env.reg_read(regs.ID, check=False) == (ID_BIGRAMS, regs.OKAY)
    await expect_words(env, 0, 0, "after reset")

    # One beat at the option word, and a burst of codebook vector 8 and the option word
    await write_option(env, 0, 0xFFFF_FFFF_FFFF_0214, regs.OKAY)
    await expect_words(env, 0x0214, 0, "image 0 option beat")
    resp = await env.dict_write(regs.DICT_IMG1 + 0x18040, beat(0x0102_0304_0506_0708) + beat(0x8001_0312),
                                model=False, expect_resp=regs.OKAY)
    assert resp == regs.OKAY, "burst of vector 8 and the option word refused"
    await expect_words(env, 0x0214, 0x0312, "image 1 option beat after vector 8")

    # Past the image's end: a burst that starts at 0x18058 or crosses it
    for address, data in ((regs.DICT_IMG0 + 0x18058, beat(1)), (regs.DICT_IMG0 + OPTION, beat(2) * 3),
                          (regs.DICT_IMG1 + 0x18058, beat(4)), (regs.DICT_IMG1 + 0x18040, beat(5) * 4),
                          (regs.DICT_IMG1 + 0x1FFF8, beat(6))):
        resp = await env.dict_write(address, data, model=False, expect_resp=regs.SLVERR)
        assert resp == regs.SLVERR, f"burst at {address:#07x} of {len(data)} bytes not refused"
    await expect_words(env, 0x0214, 0x0312, "after refused bursts")
    assert await env.read_counter(regs.CNT_DICT_REFUSED, check=False) == 5

    # Counter 43 is mapped, and so is every counter up to the last one
    assert await env.reg_read(regs.counter(BIGRAMS), check=False) == (0, regs.OKAY)
    assert await env.reg_read(regs.counter(BIGRAMS) + 4, check=False) == (0, regs.OKAY)
    assert (await env.reg_read(regs.counter(regs.COUNTERS), check=False))[1] == regs.SLVERR
    env.check()


@cocotb.test()
async def test_option_word_clearing(dut):
    """An option word is cleared by the first accepted burst after its image's commit, and only then."""
    env = TjwEnv(dut, seed=72)
    await env.start()
    words = bytes(range(64))

    # Bursts before an image's first commit leave its word alone
    await write_option(env, 0, BODY_MIN2, regs.OKAY)
    await env.load_image(0, traffic.random_image(7, env.dict_addr_width))
    await expect_words(env, BODY_MIN2, 0, "image 0 loaded without the option word before its commit")
    await env.commit(0)
    await expect_words(env, BODY_MIN2, 0, "image 0 committed")

    await env.load_image(1, traffic.random_image(8, env.dict_addr_width))
    await write_option(env, 1, BODY_MIN3, regs.OKAY)
    await env.commit(1)
    await expect_words(env, BODY_MIN2, BODY_MIN3, "image 1 committed")

    # First burst to image 0 after its commit clears it, a later one does not
    await env.dict_write(regs.DICT_IMG0 + 0x100, words, expect_resp=regs.OKAY)
    await expect_words(env, 0, BODY_MIN3, "first burst to image 0 after its commit")
    await write_option(env, 0, BODY_MIN4, regs.OKAY)
    await env.dict_write(regs.DICT_IMG0 + 0x200, words, expect_resp=regs.OKAY)
    await expect_words(env, BODY_MIN4, BODY_MIN3, "second burst to image 0")

    # The active image refuses its option beat
    await write_option(env, 1, 0x0001, regs.SLVERR)
    await expect_words(env, BODY_MIN4, BODY_MIN3, "option beat to the active image")

    # A refused burst does not clear
    await env.commit(0)
    await env.dict_write(regs.DICT_IMG1, words, burst=AxiBurstType.FIXED, expect_resp=regs.SLVERR)
    await expect_words(env, BODY_MIN4, BODY_MIN3, "malformed burst to image 1")

    # A request holds image 0 while image 1 is cleared and committed without an option word
    env.send(env.flow_beats(0x800, b"GET /held HTTP/1.1\r\n"))
    await env.drain()
    await env.dict_write(regs.DICT_IMG1 + 0x100, words, expect_resp=regs.OKAY)
    await expect_words(env, BODY_MIN4, 0, "first burst to image 1 after its commit")
    await env.commit(1)

    # Image 0 is still referenced, so its bursts are refused and its word stays
    await env.dict_write(regs.DICT_IMG0 + 0x100, words, expect_resp=regs.SLVERR)
    await write_option(env, 0, BODY_MIN2, regs.SLVERR)
    await expect_words(env, BODY_MIN4, 0, "bursts to the referenced image 0")
    env.send(env.flow_beats(0x800, b"\r\n", open=False))
    await env.drain()
    assert await env.reg_read(regs.DICT_REFCOUNT0) == (0, regs.OKAY)
    await env.dict_write(regs.DICT_IMG0 + 0x100, words, expect_resp=regs.OKAY)
    await expect_words(env, 0, 0, "first burst to image 0 once free")
    await env.commit(0)
    await expect_words(env, 0, 0, "image 0 committed without an option word")

    # No BODY in the traffic, so no bigram was counted
    assert await env.read_counter(BIGRAMS, check=False) == 0

    # The option beat is itself the first burst after the commit: cleared, then written
    await write_option(env, 1, BODY_MIN2, regs.OKAY)
    await expect_words(env, 0, BODY_MIN2, "option beat as the first burst after a commit")

    # Reset clears both words
    await env.reset()
    await expect_words(env, 0, 0, "after a reset")
    env.check()
