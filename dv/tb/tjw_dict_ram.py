"""Back door to the lane copies of the dictionary memories."""

import cocotb
from cocotb.triggers import FallingEdge

import tjw_ecc

CODE_BITS = 80
LANES = 8
PARTS = 3
PARTITION_STRIDE = 0x8000
CODEBOOK_OFFSET = 0x18000

# An image range ends with the codebook and the two option words. Older files are shorter.
IMAGE_BYTES = 0x18058


def image_words(data, words):
    """Partition words of an image file, words[part][index]."""
    result = []
    for part in range(PARTS):
        row = []
        for index in range(words):
            offset = part * PARTITION_STRIDE + 16 * index
            row.append(int.from_bytes(data[offset:offset + 8], "little") | data[offset + 8] << 64)
        result.append(row)
    return result


def image_tail(data):
    """The part of an image file that the back door does not hold: codebook and option words."""
    if len(data) > IMAGE_BYTES:
        raise ValueError(f"image file of {len(data):#x} bytes, the range ends at {IMAGE_BYTES - 1:#x}")
    return bytes(data[CODEBOOK_OFFSET:])


class DictRam:
    def __init__(self, dut, model=None):
        self.dut = dut
        self.model = model
        self.arrays = {}
        self.stuck = {}
        self.stuck_values = {}
        self.forced = 0

    def array(self, lane, image, part):
        key = (lane, image, part)
        handle = self.arrays.get(key)
        if handle is None:
            lookup = self.dut.u_dict_lookup
            handle = lookup.g_lane[lane].g_image[image].g_part[part].u_ram.g_array.mem
            self.arrays[key] = handle
        return handle

    def deposit_image(self, image, data, dict_addr_width, lanes=LANES):
        """Every lane's copy of an image file's partition words, without the model, which takes
        the file through load_image(). Returns the words and the tail to write on s_axi_dict."""
        tail = image_tail(data)
        words = image_words(data, 1 << dict_addr_width)
        for part in range(PARTS):
            for index, word in enumerate(words[part]):
                code = tjw_ecc.encode(word)
                for lane in range(lanes):
                    self.deposit(lane, image, part, index, code, model=False)
        return words, tail

    def read(self, lane, image, part, index):
        value = self.array(lane, image, part)[index].value
        if not value.is_resolvable:
            return None
        return int(value)

    def deposit(self, lane, image, part, index, codeword, model=True):
        """Write one copy; the simulator applies it in the current time step's write phase."""
        self.array(lane, image, part)[index].value = codeword & ((1 << CODE_BITS) - 1)
        if model and self.model is not None:
            self.model.set_copy(lane, image, part, index, codeword)

    def flip(self, lane, image, part, index, *positions, model=True):
        """Flip codeword bits of the model's copy and deposit the result; returns it.

        Without a model the copy is taken from the memory as read now.
        """
        if self.model is not None:
            codeword = self.model.copy(lane, image, part, index)
        else:
            codeword = self.read(lane, image, part, index)
            assert codeword is not None, f"copy {(lane, image, part, index)} holds unknown bits"
        for position in positions:
            codeword ^= 1 << position
        self.deposit(lane, image, part, index, codeword, model=model)
        return codeword

    def compare(self, lane, image, part, index):
        """The copy against the model's; returns a message when they differ."""
        seen = self.read(lane, image, part, index)
        expected = self.model.copy(lane, image, part, index)
        if seen != expected:
            where = f"lane {lane} image {image} part {part} index {index:#x}"
            seen_text = "unknown" if seen is None else f"{seen:#022x}"
            return f"{where}: copy {seen_text}, model {expected:#022x}"
        return None

    # Stuck bits
    def stick(self, lane, image, part, index, bit, value):
        """Hold one bit of a copy at value, as a stuck memory cell would, until unstick().

        The bit is checked at every falling edge of clk and forced back when a write changed
        it. A write takes effect at a rising edge and no read of the same word can follow
        before the next rising edge, so every read of the word sees the stuck bit.
        """
        key = (lane, image, part, index, bit)
        self.unstick(*key)
        self.stuck_values[key] = value & 1
        self.stuck[key] = cocotb.start_soon(self._hold(lane, image, part, index, bit, value & 1))

    def unstick(self, lane, image, part, index, bit):
        self.stuck_values.pop((lane, image, part, index, bit), None)
        task = self.stuck.pop((lane, image, part, index, bit), None)
        if task is not None:
            task.cancel()

    def sync_model(self):
        """Put the stuck bits into the model's copies again.

        The model takes a loader write when the burst's response arrives, which can be after
        the bit was forced back, and the write clears the copy in the model.
        """
        for (lane, image, part, index, bit), value in self.stuck_values.items():
            codeword = self.model.copy(lane, image, part, index)
            codeword = codeword & ~(1 << bit) | value << bit
            self.model.set_copy(lane, image, part, index, codeword)

    def unstick_all(self):
        for key in list(self.stuck):
            self.unstick(*key)

    async def _hold(self, lane, image, part, index, bit, value):
        word = self.array(lane, image, part)[index]
        edge = FallingEdge(self.dut.clk)
        while True:
            current = word.value
            if current.is_resolvable:
                codeword = int(current)
                if (codeword >> bit & 1) != value:
                    codeword ^= 1 << bit
                    word.value = codeword
                    self.forced += 1
                    if self.model is not None:
                        self.model.set_copy(lane, image, part, index, codeword)
            await edge
