"""Self-tests of run decoding: percent levels, overlong UTF-8, HTML entities."""

import html
import os
import random
import re
import sys
import urllib.parse

import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tjw_normalize import (  # noqa: E402
    NAMED_ENTITIES, NORM_ALL, NORM_HTML_ENTITY, NORM_PCT_NESTED, NORM_UTF8_OVERLONG,
    decode_step3, normalize_run, percent_decode)

unquote = urllib.parse.unquote_to_bytes


def entities(data):
    return decode_step3(data, False, True)


def overlong(data):
    return decode_step3(data, True, False)


# Percent levels

@pytest.mark.parametrize("run", [
    b"", b"a", b"%41", b"%2541", b"%252541", b"%25%34%31", b"%25%34", b"%25%3", b"%25%", b"%25",
    b"%%34%31", b"%2%35", b"%25zz", b"%25%32%37", b"%2527", b"%25%2541", b"%4%41", b"%zz%",
    b"%C0%AE", b"%25C0%25AE", b"\xe9%25e9", b"%%%%", b"%2B%252B"])
def test_percent_levels_match_unquote(run):
    once = unquote(run)
    twice = unquote(once)
    assert percent_decode(run, False) == (once, False)
    assert percent_decode(run, True) == (twice, twice != once)


def test_percent_levels_random():
    generator = random.Random(21)
    alphabet = b"%%%%2253aAfFgG+ \xc0"
    for _ in range(2000):
        run = bytes(generator.choice(alphabet) for _ in range(generator.randint(0, 16)))
        once = unquote(run)
        twice = unquote(once)
        assert percent_decode(run, False) == (once, False)
        assert percent_decode(run, True) == (twice, twice != once)


def test_triple_encoding_keeps_one_level():
    assert percent_decode(b"%252541", True) == (b"%41", True)
    assert percent_decode(b"%25252541", True) == (b"%2541", True)
    assert percent_decode(b"%2541", False) == (b"%41", False)


def test_nested_flag_needs_a_second_level_escape():
    assert percent_decode(b"%41%42", True) == (b"AB", False)
    assert percent_decode(b"%25", True) == (b"%", False)
    assert percent_decode(b"%25%34", True) == (b"%4", False)
    assert percent_decode(b"%25%34%31", True) == (b"A", True)


# Named entities

@pytest.mark.parametrize("name", sorted(NAMED_ENTITIES))
def test_named_entities(name):
    value = NAMED_ENTITIES[name]
    assert entities(name) == (bytes([value]), True)
    assert entities(b"x" + name + b"y") == (b"x" + bytes([value]) + b"y", True)
    assert entities(name.upper()) == (name.upper(), False)
    assert entities(name[:1] + name[1:2].upper() + name[2:]) == \
        (name[:1] + name[1:2].upper() + name[2:], False)
    assert entities(name[:-1]) == (name[:-1], False)
    assert entities(name[:-1] + b" ") == (name[:-1] + b" ", False)


def test_named_entity_values():
    assert entities(b"&lt;&gt;&amp;&quot;&apos;") == (b"<>&\"'", True)


# Numeric references

@pytest.mark.parametrize("digits", range(1, 8))
def test_decimal_references_up_to_seven_digits(digits):
    text = b"65".rjust(digits, b"0") if digits >= 2 else b"9"
    value = int(text)
    assert entities(b"&#" + text + b";") == (bytes([value]), True)
    assert entities(b"&#" + text) == (bytes([value]), True)
    assert entities(b"&#" + text + b"x") == (bytes([value]) + b"x", True)
    assert entities(b"&#" + text + b";;") == (bytes([value]) + b";", True)


@pytest.mark.parametrize("digits", range(1, 7))
@pytest.mark.parametrize("mark", [b"x", b"X"])
def test_hex_references_up_to_six_digits(digits, mark):
    for text in (b"4a", b"4A", b"Fe", b"fE"):
        padded = text.rjust(digits, b"0") if digits >= 2 else text[1:]
        value = int(padded, 16)
        assert entities(b"&#" + mark + padded + b";") == (bytes([value]), True)
        assert entities(b"&#" + mark + padded) == (bytes([value]), True)
        assert entities(b"&#" + mark + padded + b"g;") == (bytes([value]) + b"g;", True)


@pytest.mark.parametrize("text", [
    b"&#00000065;", b"&#00000065", b"&#000000001;", b"&#x0000041;", b"&#X0000041", b"&#x00000000ff;"])
def test_long_digit_runs_stay_literal(text):
    assert entities(text) == (text, False)


@pytest.mark.parametrize("text, out, decoded", [
    (b"&#255;", b"\xff", True), (b"&#256;", b"&#256;", False), (b"&#xff;", b"\xff", True),
    (b"&#XFF", b"\xff", True), (b"&#x100;", b"&#x100;", False), (b"&#0;", b"\x00", True),
    (b"&#x0;", b"\x00", True), (b"&#9999999;", b"&#9999999;", False),
    (b"&#0000255;", b"\xff", True), (b"&#0000256;", b"&#0000256;", False)])
def test_reference_values(text, out, decoded):
    assert entities(text) == (out, decoded)


@pytest.mark.parametrize("text", [b"&#;", b"&#x;", b"&#X;", b"&#", b"&#x", b"&", b"&#-1;", b"&# 65;",
                                  b"&#xg;", b"&x41;", b"& #65;", b"&&#;"])
def test_references_without_digits_stay_literal(text):
    assert entities(text) == (text, False)


def test_references_back_to_back():
    assert entities(b"&#60;&#x3e;&#65&#66") == (b"<>AB", True)
    assert entities(b"&&#65;") == (b"&A", True)
    assert entities(b"&#&#65;") == (b"&#A", True)


# Overlong UTF-8

def test_every_two_byte_overlong_form():
    for lead in (0xC0, 0xC1):
        for second in range(0x80, 0xC0):
            value = (lead & 1) << 6 | second & 0x3F
            assert overlong(bytes([lead, second])) == (bytes([value]), True)


def test_every_three_and_four_byte_overlong_form():
    for second in (0x80, 0x81):
        for third in range(0x80, 0xC0):
            value = (second & 1) << 6 | third & 0x3F
            assert overlong(bytes([0xE0, second, third])) == (bytes([value]), True)
            assert overlong(bytes([0xF0, 0x80, second, third])) == (bytes([value]), True)


@pytest.mark.parametrize("text", [
    b"\xc0", b"\xc0\x7f", b"\xc0\xc0", b"\xc1\x41", b"\xe0\x80", b"\xe0\x80\x7f", b"\xe0\x80\xc0",
    b"\xe0\x82\x80", b"\xe0\x9f\xbf", b"\xe0\x7f\x80", b"\xf0\x80\x80", b"\xf0\x80\x82\x80",
    b"\xf0\x81\x80\x80", b"\xf0\x80\x80\x7f", b"\xf0\x80\x80\xc0", b"\xf0\x90\x80\x80",
    b"\xc2\xa9", b"\xc3\xa9", b"\xe0\xa0\x80", b"\xe2\x82\xac", b"\xf0\x9f\x98\x80", b"\xf8\x80\x80\x80\xaf",
    b"\xc2\x80", b"\x80\xaf", b"\xbf"])
def test_other_sequences_pass_unchanged(text):
    assert overlong(text) == (text, False)


def test_overlong_after_a_failed_lead():
    assert overlong(b"\xc0\xc0\xae") == (b"\xc0.", True)
    assert overlong(b"\xe0\x80\xc1\x81") == (b"\xe0\x80A", True)
    assert overlong(b"\xf0\x80\x80\xc0\xaf") == (b"\xf0\x80\x80/", True)
    assert overlong(b"\xf0\xe0\x80\xaf") == (b"\xf0/", True)


def test_overlong_and_entity_rules_switch_separately():
    data = b"\xc0\xae&lt;"
    assert decode_step3(data, False, False) == (data, False)
    assert decode_step3(data, True, False) == (b".&lt;", True)
    assert decode_step3(data, False, True) == (b"\xc0\xae<", True)
    assert decode_step3(data, True, True) == (b".<", True)


# One pass

@pytest.mark.parametrize("text, out", [
    (b"\xc0\xa6lt;", b"&lt;"), (b"&#38;lt;", b"&lt;"), (b"&amp;lt;", b"&lt;"), (b"&#38;#65;", b"&#65;"),
    (b"&#x26;#x41;", b"&#x41;"), (b"&#192;\xae", b"\xc0\xae"), (b"&#xe0;\x80\xae", b"\xe0\x80\xae"),
    (b"\xc0\xa6\xc0\xa3\xc0\xb6\xc0\xb5;", b"&#65;"), (b"&#xC0;&#xAE;", b"\xc0\xae")])
def test_produced_bytes_are_not_decoded_again(text, out):
    assert decode_step3(text, True, True) == (out, True)


def test_step_two_output_feeds_step_three():
    assert normalize_run(b"%26lt%3B", False, NORM_HTML_ENTITY) == (b"<", True)
    assert normalize_run(b"%26lt%3B", False, 0) == (b"&lt;", False)
    assert normalize_run(b"%c0%ae%c0%ae/", False, NORM_UTF8_OVERLONG) == (b"../", True)
    assert normalize_run(b"%25c0%25ae", False, NORM_ALL) == (b".", True)
    assert normalize_run(b"%25c0%25ae", False, NORM_UTF8_OVERLONG) == (b"%c0%ae", False)
    assert normalize_run(b"%2526lt;", False, NORM_PCT_NESTED | NORM_HTML_ENTITY) == (b"<", True)


def test_case_folding_is_last():
    assert normalize_run(b"&#65;", False, NORM_HTML_ENTITY) == (b"a", True)
    assert normalize_run(b"&#X4A", False, NORM_HTML_ENTITY) == (b"j", True)
    assert normalize_run(b"\xc1\x81", False, NORM_UTF8_OVERLONG) == (b"a", True)
    assert normalize_run(b"%2541", False, NORM_PCT_NESTED) == (b"a", True)
    assert normalize_run(b"&LT;", False, NORM_ALL) == (b"&lt;", False)
    assert normalize_run(b"%41", False, NORM_ALL) == (b"a", False)


def test_plus_to_space_comes_first():
    assert normalize_run(b"a+b%2B%252B", True, NORM_PCT_NESTED) == (b"a b++", True)
    assert normalize_run(b"a+b%2B%252B", False, 0) == (b"a+b+%2b", False)
    assert normalize_run(b"&#43;+", True, NORM_HTML_ENTITY) == (b"+ ", True)


def test_reset_setting_is_one_level():
    generator = random.Random(5)
    alphabet = b"%%25&#;xX0146aAlt\xc0\xe0\xf0\x80\xae+"
    for _ in range(2000):
        run = bytes(generator.choice(alphabet) for _ in range(generator.randint(0, 20)))
        plus = generator.random() < 0.5
        expected = unquote(run.replace(b"+", b" ") if plus else run).lower()
        expected = bytes(value | 0x20 if 0x41 <= value <= 0x5A else value for value in expected)
        assert normalize_run(run, plus, 0) == (expected, False)


# Run ends cutting a sequence

def prefixes(sequence):
    return [sequence[:length] for length in range(1, len(sequence))]


@pytest.mark.parametrize("cut", prefixes(b"%25%32%37"))
def test_level_two_escape_cut_at_run_end(cut):
    once = unquote(cut)
    assert normalize_run(cut, False, NORM_PCT_NESTED) == (unquote(once).lower(), unquote(once) != once)


def test_level_two_cut_examples():
    assert normalize_run(b"%25%34", False, NORM_ALL) == (b"%4", False)
    assert normalize_run(b"%25%3", False, NORM_ALL) == (b"%%3", False)
    assert normalize_run(b"%25%32%3", False, NORM_ALL) == (b"%2%3", False)


@pytest.mark.parametrize("sequence, value", [
    (b"&#0000065;", 0x41), (b"&#x00004A;", 0x4A), (b"&#X0000fF;", 0xFF), (b"&#255;", 0xFF)])
def test_reference_cut_at_run_end(sequence, value):
    for cut in prefixes(sequence) + [sequence]:
        digits = cut.lstrip(b"&#").lstrip(b"xX").rstrip(b";")
        out, decoded = normalize_run(cut, False, NORM_HTML_ENTITY)
        if digits:
            assert (out, decoded) == (bytes([value if cut == sequence else
                                              int(digits, 16 if cut[2:3] in b"xX" else 10)]).lower(),
                                      True), cut
        else:
            assert (out, decoded) == (cut.lower(), False), cut


def test_named_entity_cut_at_run_end():
    for name in NAMED_ENTITIES:
        for cut in prefixes(name):
            assert normalize_run(cut, False, NORM_ALL) == (cut, False)


@pytest.mark.parametrize("sequence", [b"\xc0\xae", b"\xc1\xbf", b"\xe0\x80\xaf", b"\xe0\x81\x81",
                                      b"\xf0\x80\x80\xae", b"\xf0\x80\x81\xbc"])
def test_overlong_cut_at_run_end(sequence):
    for cut in prefixes(sequence):
        assert normalize_run(cut, False, NORM_ALL) == (cut, False)
    assert normalize_run(sequence, False, NORM_ALL)[1]


# An independent statement of the step 3 rules, as one regular expression

STEP3 = re.compile(
    rb"&(lt|gt|amp|quot|apos);"
    rb"|&#([0-9]{1,7})(?![0-9]);?"
    rb"|&#[xX]([0-9a-fA-F]{1,6})(?![0-9a-fA-F]);?"
    rb"|([\xc0\xc1][\x80-\xbf]|\xe0[\x80\x81][\x80-\xbf]|\xf0\x80[\x80\x81][\x80-\xbf])")


def step3_by_regex(data):
    decoded = False

    def replace(match):
        nonlocal decoded
        if match.group(4):
            sequence = match.group(4)
            decoded = True
            return bytes([(sequence[-2] & 1) << 6 | sequence[-1] & 0x3F])
        if match.group(1):
            decoded = True
            return bytes([NAMED_ENTITIES[b"&" + match.group(1) + b";"]])
        value = int(match.group(2), 10) if match.group(2) else int(match.group(3), 16)
        if value > 0xFF:
            return match.group(0)
        decoded = True
        return bytes([value])

    return STEP3.sub(replace, data), decoded


def test_step3_against_regex():
    generator = random.Random(9)
    pieces = [b"&", b"#", b"x", b"X", b";", b"0", b"1", b"2", b"5", b"6", b"9", b"a", b"F", b"g",
              b"lt", b"gt", b"amp", b"quot", b"apos", b"&#", b"&#x", b"\xc0", b"\xc1", b"\xe0", b"\xf0",
              b"\x80", b"\x81", b"\xae", b"\xbf", b"\xc2", b"\x7f"]
    for _ in range(5000):
        data = b"".join(generator.choice(pieces) for _ in range(generator.randint(0, 14)))
        assert decode_step3(data, True, True) == step3_by_regex(data), data


# Where html.unescape follows other rules

def unescaped(data):
    return html.unescape(data.decode("latin-1"))


def ours(data):
    return entities(data)[0].decode("latin-1")


HTML_DIFFERENCES = [
    (b"&lt", "a name without its semicolon is literal here, HTML5 accepts some without"),
    (b"&ltx", "HTML5 takes the longest name prefix it knows"),
    (b"&AMP;", "upper-case names are literal here"),
    (b"&LT", "upper-case name without semicolon"),
    (b"&Lt;", "HTML5 has many more names, &Lt; is U+226A"),
    (b"&nbsp;", "only five names are decoded here"),
    (b"&copy", "only five names, and none without semicolon"),
    (b"&#128;", "HTML5 maps 0x80 to 0x9F through cp1252, here the value is the byte"),
    (b"&#x80;", "cp1252 mapping in hex"),
    (b"&#x9f;", "cp1252 mapping at the top of the range"),
    (b"&#0;", "HTML5 gives U+FFFD for zero, here byte 0x00"),
    (b"&#1;", "HTML5 drops control code points, here they are bytes"),
    (b"&#x7f;", "HTML5 drops DEL"),
    (b"&#11;", "HTML5 drops vertical tab"),
    (b"&#256;", "values of 256 or more stay literal here"),
    (b"&#x100;", "values of 256 or more in hex"),
    (b"&#9999999;", "HTML5 gives U+FFFD above U+10FFFF, here literal"),
    (b"&#00000065;", "eight decimal digits stay literal here, HTML5 has no digit limit"),
    (b"&#x0000041;", "seven hex digits stay literal here"),
]


@pytest.mark.parametrize("data, reason", HTML_DIFFERENCES)
def test_html_unescape_differences(data, reason):
    assert ours(data) != unescaped(data), reason


@pytest.mark.parametrize("data", [b"&lt;", b"&gt;", b"&amp;", b"&quot;", b"&apos;", b"&#65;", b"&#65",
                                  b"&#x41;", b"&#X41", b"&#255;", b"&#xFF", b"&#13;", b"&#;", b"&#x;",
                                  b"&#0000065;", b"&#x00041;", b"a&b", b"&#65;&lt;x"])
def test_html_unescape_agrees_elsewhere(data):
    assert ours(data) == unescaped(data)
