"""Failed checks of a top-level simulation log, sorted by kind.

Under fading the testbench's header and bit error checks, and erasures of
symbols whose pilots are too noisy, count channel errors, so the measurement
scripts take them as notes. Every other failed check, and every comparison
with the model, fails the run.
"""
import re

# header_checker and check_bit_errors of tb_top, and the bit checks of the random runs
CHANNEL = [
    re.compile(r"^frame \d+: \d+ bits corrected, \d+ flipped$"),
    re.compile(r"^frame \d+: header registers captured "),
    re.compile(r"^frame \d+: information bit \d+ \(header bit \d+\) differs$"),
    re.compile(r"^constellation \d+: \d+ bit errors in \d+ bits"),
    re.compile(r"^frame \d+: \d+ bit errors in \d+ bits"),
]

MODEL = [
    re.compile(r"output beats differ from the receiver model"),
    re.compile(r"sequencer decisions differ from the sequencer model"),
    re.compile(r"register reads differ from the model"),
    re.compile(r"^header registers (show|of) frame count"),
    re.compile(r"self-test"),
    re.compile(r"^model stages: \d+ mismatches"),
    re.compile(r"^lock supervisor model"),
    re.compile(r"model stage mismatch"),
    re.compile(r"front end model mismatch"),
    re.compile(r"lock supervisor model mismatch"),
    re.compile(r"model self-test failed"),
    re.compile(r"^stage (sink|stream) "),
]

# erasures from a low pilot SNR in a fade, when every scoreboard error is an erased beat
ERASURES = re.compile(r"^(\d+) scoreboard errors, first: frame \d+ symbol \d+ carrier \d+: erasure$")
ERASED_BEATS = re.compile(r"^stats: \d+ beats, .* (\d+) erasures,", re.M)

CHECK = re.compile(r"^check failed: (.*)$")
ERROR = re.compile(r"^ERROR: [^:]*:\d+: (.*)$")
CLOSING = re.compile(r"^FAIL \S+ ((model stages|lock supervisor model).*)$")
# the testbench's count of its own failed checks, each printed on its own line
SUMMARY = re.compile(r"^\d+ checks failed$")
STAGE_TOTAL = re.compile(r"^model stages: \d+ values compared, \d+ mismatches", re.M)
BEAT_TOTAL = re.compile(r"^model: \d+ beats compared, \d+ mismatches", re.M)


def classify(text):
    """Failed checks of a log as (model, channel, other) lists of texts."""
    model, channel, other = [], [], []
    for line in text.splitlines():
        line = line.rstrip()
        for pattern in (CHECK, ERROR, CLOSING):
            match = pattern.match(line)
            if match:
                break
        else:
            continue
        reason = match.group(1)
        if pattern is ERROR and SUMMARY.match(reason):
            continue
        if pattern is CHECK and (any(p.search(reason) for p in CHANNEL)
                                 or only_erasures(reason, text)):
            channel.append(reason)
        elif any(p.search(reason) for p in MODEL):
            model.append(reason)
        else:
            other.append(reason)
    if not STAGE_TOTAL.search(text):
        model.append("no model stage summary in the log")
    if not BEAT_TOTAL.search(text):
        model.append("no output beat comparison in the log")
    return model, channel, other


def only_erasures(reason, text):
    match = ERASURES.match(reason)
    erased = ERASED_BEATS.search(text)
    return bool(match and erased and match.group(1) == erased.group(1))


def lock_losses(text):
    """LOCK_LOSS as the testbench read it at the end, or None."""
    match = re.search(r"^model: counters .*\bCNT_LOCK_LOSS (\d+)", text, re.M)
    return int(match.group(1)) if match else None


def first(reasons, count=2):
    """A short text of the first reasons of a list."""
    text = "; ".join(reasons[:count])
    if len(reasons) > count:
        text += f"; {len(reasons) - count} more"
    return text
