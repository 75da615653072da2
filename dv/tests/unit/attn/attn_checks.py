"""Checks of one ATTN command's log against its expected expansion
(attention sequencer page, "Single query (decode)", "Order and overlap",
"Progressive precision (refetch queue)"). Each function returns a list of
error texts; an empty list is a pass."""

from attn_bench import ENG_NAMES
from model import nh_desc as D

# An offer already standing, or picked before a failing completion was
# seen, may still leave after it: the completion passes through the
# sequencer's completion FIFO and the pick through its P register and offer
# register (page, "Implementation"). Offers first seen later are issues
# after the failure.
FAIL_GRACE = 2


def _name(key):
    return "(" + ", ".join(str(k) for k in key) + ")"


def _diff(words, exp):
    return ", ".join(f"w{i} {words[i]:#x} (expected {exp[i]:#x})" for i in range(16)
                     if words[i] != exp[i])


def check_fields(plan, bench, complete=True):
    """Every offered sub-command is one of the expected ones, exact in every
    word and on the right engine, issued once; with ``complete`` every
    expected (not optional) one was issued."""
    errs = []
    for cyc, eng, key, words, exp in bench.field_errors:
        errs.append(f"cycle {cyc}: {_name(key)} on {ENG_NAMES[eng]}: {_diff(words, exp)}")
    for cyc, eng, words in bench.unmatched:
        best = None
        for key, e, w in plan.subs:
            n = sum(a != b for a, b in zip(words, w))
            if best is None or n < best[0]:
                best = (n, key, e, w)
        if best is None:
            errs.append(f"cycle {cyc}: unexpected sub-command to {ENG_NAMES[eng]}: "
                        f"{[hex(x) for x in words]}")
        else:
            n, key, e, w = best
            where = "" if e == eng else f" on {ENG_NAMES[eng]} instead of {ENG_NAMES[e]}"
            errs.append(f"cycle {cyc}: sub-command nearest {_name(key)}{where}: "
                        f"{_diff(words, w) or 'same words, already issued'}")
    if complete:
        missing = [key for key, _, _ in plan.subs
                   if key not in bench.subs and key not in plan.optional]
        if missing:
            errs.append(f"sub-commands never issued: {', '.join(_name(k) for k in missing[:8])}"
                        f"{' ...' if len(missing) > 8 else ''} ({len(missing)})")
    return errs


_EVENT_FIELD = {"cpl": "cpl", "iss": "issue", "flag": "flag"}
_EVENT_TEXT = {"cpl": "completed", "iss": "issued", "flag": "pulsed its flags"}


def check_rules(plan, bench):
    """No sub-command offered before its prerequisites (each rule of the
    page as a compare of cycles)."""
    errs = []
    for key, rec in bench.subs.items():
        if key not in plan.rules:
            continue
        for event, pre in plan.rules[key]:
            other = bench.subs.get(pre)
            when = None if other is None else other.get(_EVENT_FIELD[event])
            if when is None or not when < rec["offer"]:
                what = _EVENT_TEXT[event]
                errs.append(f"{_name(key)} offered at {rec['offer']} before {_name(pre)} "
                            f"{what} ({when})")
    return errs


def _buffer_errs(bench, users, region):
    errs = []
    last = {}
    for fetch, consumer, buf in sorted(users, key=lambda u: bench.subs.get(u[0], {}).get(
            "issue") or 1 << 60):
        rec = bench.subs.get(fetch)
        if rec is None:
            continue
        prev = last.get(buf)
        if prev is not None:
            cons = bench.subs.get(prev[1])
            done = None if cons is None else cons["cpl"]
            if cons is not None and (done is None or not done < rec["offer"]):
                errs.append(f"{region} buffer {buf}: {_name(fetch)} offered at {rec['offer']} "
                            f"while {_name(prev[1])} (reading {_name(prev[0])}) completes at "
                            f"{done}")
        last[buf] = (fetch, consumer)
    return errs


def check_buffers(plan, bench):
    """Double buffers: a fetch into a K or V buffer is offered only after the
    sub-command that reads the buffer's previous contents completed."""
    return (_buffer_errs(bench, plan.k_buffer_users(), "K")
            + _buffer_errs(bench, plan.v_buffer_users(), "V"))


def check_spad(plan, bench, start, first_offer, writes=True):
    """Reads: the slot header (with KL_TOKENS or KL_HEADS) and the two
    parameter words, nothing else; writes: exactly the column records (and
    the zero P rows), every one before the first sub-command offer, with
    whole-word masks and the page's contents."""
    errs = []
    want_rd = {plan.param_addr // 8, plan.param_addr // 8 + 1}
    if plan.kl_tokens or plan.kl_heads:
        want_rd.add(plan.slot // 8)
    got_rd = {w for c, w in bench.spad.reads if c >= start}
    if got_rd != want_rd:
        errs.append(f"scratchpad reads of words {sorted(got_rd)}, expected {sorted(want_rd)}")
    exp = plan.record_words() if writes else {}
    got = {}
    for cyc, waddr, data, mask in bench.spad.writes:
        if cyc < start:
            continue
        if mask != 0xFF:
            errs.append(f"cycle {cyc}: write of word {waddr:#x} with mask {mask:#x}")
        if first_offer is not None and cyc > first_offer:
            errs.append(f"cycle {cyc}: write of word {waddr:#x} after the first sub-command "
                        f"offer ({first_offer})")
        got[waddr] = data
    if getattr(plan, "records_optional", False) and not got:
        exp = {}
    for waddr, data in got.items():
        if waddr not in exp:
            errs.append(f"write of word {waddr:#x} (byte {8 * waddr:#x}) outside the records")
        elif data != exp[waddr]:
            errs.append(f"record word {waddr:#x}: {data:#018x}, expected {exp[waddr]:#018x}")
    missing = sorted(set(exp) - set(got))
    if missing:
        errs.append(f"record words never written: {[hex(8 * m) for m in missing[:6]]}")
    return errs


def check_completion(plan, bench, start, status, tag=None):
    """One completion of the ATTN with ``status``, after every issued
    sub-command completed; ``imp_layer_done`` once with IMP_EN and OK."""
    errs = []
    cpls = [c for c in bench.cpls if c[0] >= start]
    if len(cpls) != 1:
        return [f"{len(cpls)} completions of the ATTN command"]
    cyc, got = cpls[0]
    if got != status:
        errs.append(f"ATTN status {D.STATUS_NAMES.get(got, got)}, expected "
                    f"{D.STATUS_NAMES.get(status, status)}")
    for key, rec in bench.subs.items():
        if rec["cpl"] is None or not rec["cpl"] < cyc:
            errs.append(f"ATTN completed at {cyc} before {_name(key)} completed ({rec['cpl']})")
    done = [c for c in bench.layer_done if c >= start]
    want = 1 if (plan is not None and plan.imp_en and status == D.ST_OK) else 0
    if len(done) != want:
        errs.append(f"imp_layer_done pulsed {len(done)} times, expected {want}")
    elif done and done[0] < max([r["cpl"] or 0 for r in bench.subs.values()] + [0]):
        errs.append("imp_layer_done before the last sub-command completed")
    return errs


def _own_at(bench, cyc):
    val = 0
    for c, own in bench.own:
        if c > cyc:
            break
        val = own
    return val


def check_own(plan, bench, start, end):
    """``att_own`` is the owned set (K_CHAN, V_CHAN, ARRAY, VECTOR) from the
    cycle after the command's acceptance to its completion, and zero two
    cycles after the completion (a register)."""
    errs = []
    want = plan.own_mask()
    for cyc in [start + 1] + [c for c, _ in bench.own if start + 1 < c < end]:
        own = _own_at(bench, cyc)
        if own != want:
            errs.append(f"cycle {cyc}: att_own {own:#x}, expected {want:#x}")
            break
    after = _own_at(bench, end + 2)
    if after:
        errs.append(f"att_own {after:#x} after the completion at {end}")
    return errs


def check_busy_progress(bench, accepted, end):
    """``busy`` from the cycle after the acceptance to the completion;
    ``progress`` pulses for each sub-command issued or completed: for an
    issue, between the offer's first cycle and two cycles after the take
    (the page does not say whether a sub-command is issued when offered or
    when taken; the two differ only when an engine drops a raised ready),
    for a completion within two cycles of it (a register; two events may
    share a pulse)."""
    errs = []
    for cyc, busy in bench.busy:
        if accepted < cyc < end and not busy:
            errs.append(f"cycle {cyc}: busy low while the command runs ({accepted}..{end})")
            break
    pulses = set(bench.progress)
    events = [(bench.subs[k]["offer"], c, f"issue of {_name(k)}")
              for c, e, k, w in bench.issues]
    events += [(c, c, f"completion of {_name(k)}") for c, e, k, s in bench.sub_cpls]
    lost = sorted((c, t) for lo, c, t in events if not pulses & set(range(lo, c + 3)))
    if lost:
        errs.append(f"no progress pulse for {len(lost)} sub-command events, first: "
                    + "; ".join(f"{t} at {c}" for c, t in lost[:3]))
    return errs


MAX_OUTSTANDING = 4


def check_outstanding(bench):
    """At most four sub-commands outstanding per owned engine (page,
    "Implementation")."""
    errs = []
    for cyc, eng, key, _ in bench.issues:
        n = sum(1 for r in bench.subs.values() if r["eng"] == eng and r["issue"] <= cyc
                and (r["cpl"] is None or r["cpl"] > cyc))
        if n > MAX_OUTSTANDING:
            errs.append(f"cycle {cyc}: {n} sub-commands outstanding on {ENG_NAMES[eng]} "
                        f"after {_name(key)}")
            break
    return errs


def check_failure(bench, fail_cycle):
    """Nothing is issued after a failing completion (an offer first seen up
    to ``FAIL_GRACE`` cycles later excepted)."""
    late = [(rec["offer"], key) for key, rec in bench.subs.items()
            if rec["offer"] > fail_cycle + FAIL_GRACE]
    return [f"{_name(k)} offered at {c}, after the failing completion at {fail_cycle}"
            for c, k in sorted(late)[:6]]
