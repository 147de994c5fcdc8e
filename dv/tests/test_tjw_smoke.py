"""One flow end to end."""

import os
import subprocess
import sys
import tempfile

import cocotb

import tjw_http as http
import tjw_regs as regs
from tjw_env import TjwEnv


async def one_flow(env, flow, requests, cuts=None, close=True, holes=0.0):
    data = b"".join(requests)
    env.send(env.flow_beats(flow, data, cuts=cuts, close=close, holes=holes))
    await env.drain()


@cocotb.test()
async def test_get(dut):
    env = TjwEnv(dut, seed=11)
    await env.setup()
    await one_flow(env, 0x2A1, [http.get(b"/index.html?user=admin&id=42")])
    env.check()


@cocotb.test()
async def test_post_length(dut):
    env = TjwEnv(dut, seed=12)
    await env.setup()
    body = b"name=J%C3%BCrgen+Meier&comment=hello+world&id=%27%20OR%201%3D1"
    await one_flow(env, 5, [http.post(b"/form", body)])
    env.check()


@cocotb.test()
async def test_post_chunked(dut):
    env = TjwEnv(dut, seed=13)
    await env.setup()
    request = http.chunked(b"/upload", [b"q=sele", b"ct+*+from+users", b"&x=%3Cscript%3E"],
                           trailers=[(b"X-Check", b"done")])
    await one_flow(env, 6, [request])
    env.check()


@cocotb.test()
async def test_pipelined(dut):
    env = TjwEnv(dut, seed=14)
    await env.setup()
    requests = [http.get(b"/a"), http.post(b"/b", b"x=1&y=2"), http.get(b"/c?d=e"),
                http.chunked(b"/f", [b"g=h"]), http.get(b"/i/j/k")]
    await one_flow(env, 7, requests, holes=0.3)
    await env.check_counters()
    env.check()


def build_trained_image(folder):
    """Train a dictionary on a generated corpus, the way users do."""
    model_dir = os.path.join(os.path.dirname(__file__), "..", "model")
    corpus = os.path.join(folder, "corpus")
    image = os.path.join(folder, "dict.img")
    subprocess.run([sys.executable, os.path.join(model_dir, "tjw_corpus.py"), "--out", corpus],
                   check=True)
    subprocess.run([sys.executable, os.path.join(model_dir, "tjw_dict.py"), "--train",
                    os.path.join(corpus, "train"), "--terms", "4096", "--levels", "8", "--k", "3",
                    "--out", image], check=True)
    with open(image, "rb") as handle:
        return handle.read()


@cocotb.test()
async def test_trained_dictionary(dut):
    env = TjwEnv(dut, seed=15)
    await env.start()
    with tempfile.TemporaryDirectory() as folder:
        image = build_trained_image(folder)
    assert len(image) == regs.IMAGE_BYTES
    await env.load_image(1, image)
    await env.reg_write(regs.DICT_COMMIT, 1)
    await env.poll(regs.DICT_ACTIVE, 0xFFFFFFFF, 1)
    requests = [http.get(b"/search?q=%3Cscript%3Ealert(1)%3C/script%3E"),
                http.post(b"/login", b"user=admin%27+or+1%3D1--&pass=x"),
                http.get(b"/static/../../etc/passwd"),
                http.chunked(b"/api", [b"cmd=cat+/etc/", b"passwd;ls"])]
    await one_flow(env, 0x2A1, requests)
    await env.check_counters()
    env.check()
