"""Double-bit errors of the scratchpad (architecture, "Scratchpad"; Fault
sources; Register map, "Scratchpad ECC, scrubber, injection and
arbitration"), as far as the model follows them.

``SpadPoison`` keeps the armed word-mode injection and the set of poisoned
scratchpad words. A write that touches the armed word stores it with the
two chosen bits flipped: the word is poisoned and the injection disarms. A
write of all eight bytes of a poisoned word stores a clean word. Every read
of a poisoned word by a client counts one double-bit error
(``ECC_DBE_COUNT``) and gives one SPAD_DBE event, whose info is the client
in bits 39:37 and the word address below.

``reads_of`` lists which read of a command meets which poisoned word; the
consumers' POISON events that follow from those reads (Fault sources, "Info
field": operand sequencer, vector unit with its function-table load, DMA,
SELECT engine with IMP_LOAD and IMP_ADD, attention sequencer with its slot
header and parameter reads, also when the job's abort reaches the consumer
first) are the model's (``nh_model``, ``nh_attn_model``).

Single-bit injection, bank mode, the scrubber and a partial write of a
poisoned word (a read-modify-write of a double-bit word) are not modelled:
they raise ``NotModelled``.
"""

import numpy as np

from .nh_checks import NotModelled

INFO_CLIENT_LSB = 37
WORD_BYTES = 8


def poison_info(word):
    """POISON info of the operand sequencer, the vector unit, the SELECT
    engine and the attention sequencer: the scratchpad byte address of the
    poisoned word."""
    return word * WORD_BYTES


def dbe_info(client, word):
    """SPAD_DBE info: client ``NH_SC_*`` in bits 39:37, the word address."""
    return (client << INFO_CLIENT_LSB) | word


class SpadPoison:
    """Armed injection and poisoned words of one scratchpad of ``spad_bytes``."""

    def __init__(self, spad_bytes):
        self.words = spad_bytes // WORD_BYTES
        self.armed = None
        self.poisoned = set()
        self.dbe_count = 0

    @property
    def active(self):
        """True while a word is poisoned or an injection is armed."""
        return self.armed is not None or bool(self.poisoned)

    def arm(self, word):
        """INJ_ADDR = ``word``, INJ_CTRL with arm, word mode and double set."""
        self.armed = int(word) % self.words

    def write(self, byte_index):
        """A write of the scratchpad bytes ``byte_index`` (addresses already
        wrapped)."""
        if not self.active:
            return
        index = np.asarray(byte_index, dtype=np.int64).reshape(-1)
        words, counts = np.unique(index // WORD_BYTES, return_counts=True)
        for word, count in zip(words.tolist(), counts.tolist()):
            if word == self.armed:
                self.poisoned.add(word)
                self.armed = None
            elif word in self.poisoned:
                if count < WORD_BYTES:
                    raise NotModelled(f"a partial write of the poisoned word {word:#x}")
                self.poisoned.discard(word)

    def write_range(self, addr, length, spad_bytes):
        self.write((addr + np.arange(length, dtype=np.int64)) % spad_bytes)

    def hits(self, byte_index):
        """Poisoned words among the bytes ``byte_index``, ascending."""
        if not self.poisoned:
            return []
        index = np.asarray(byte_index, dtype=np.int64).reshape(-1)
        return sorted(set((index // WORD_BYTES).tolist()) & self.poisoned)

    def read(self, word):
        """One read of the poisoned word ``word``: counts the double-bit
        error."""
        if word not in self.poisoned:
            raise ValueError(f"word {word:#x} is not poisoned")
        self.dbe_count = min(self.dbe_count + 1, 0xFFFFFFFF)

    def touches(self, byte_index):
        """True when the bytes ``byte_index`` touch the armed or a poisoned
        word."""
        if not self.active:
            return False
        index = np.asarray(byte_index, dtype=np.int64).reshape(-1)
        words = set((index // WORD_BYTES).tolist())
        return self.armed in words or bool(words & self.poisoned)

    def reads_of(self, units):
        """The reads of poisoned words among ``units``, a sequence of (client,
        key, byte addresses): one read unit each (a tile's operand or record
        reads, a VEC row), in the unit's read order. Returns [(client, key,
        word)], one per unit and poisoned word it reads, in the order of
        ``units`` and then of ascending words."""
        if not self.poisoned:
            return []
        found = []
        for client, key, index in units:
            for word in self.hits(np.asarray(index, dtype=np.int64)):
                found.append((client, key, word))
        return found
