"""Corrections of the reference model that the bench applies until the model carries them itself.

The model takes a command's code id as bits [13:10] of the word, which is {lifting, rate}. The code id
is {rate, lifting} (rate in [11:10], lifting in [13:12]), so the model decoded commands of rate 2/3 to 5/6
with another code and rejected every rate-5/6 command. The fix is applied only while the model still
reads the word that way, so that a corrected model is used as it is.
"""
from ldpcmodel import bank, family


def command_code_wrong():
    word = bank.command_word(0, 1, 1, 0, 0, 1)
    return bank.Command(word).code != family.code_id(1, 0)


def apply():
    """Returns the names of the corrections that were applied."""
    applied = []
    if command_code_wrong():
        original = bank.Command.__init__

        def init(self, word):
            original(self, word)
            self.code = family.code_id((word >> 10) & 3, (word >> 12) & 3)
            self.rejected = (self.modulation == 3 or not family.valid(self.code) or self.count == 0
                             or word & bank.RESERVED_MASK != 0)
            if not self.rejected:
                self.n = family.sizes(self.code)[0]

        bank.Command.__init__ = init
        applied.append("command code id {rate, lifting}")
    return applied
