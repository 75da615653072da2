"""The sub-commands of a single-query ATTN (attention sequencer page,
sections "Work area", "Single query (decode)" and "Progressive precision
(refetch queue)") as ordinary DMA, MATMUL and VEC descriptors, so that the
model's own DMA, ARRAY and VECTOR semantics can run them one after another
and be compared with the model's ATTN (``nh_attn_model``).

``plan(...)`` returns a ``Plan``: the column records the sequencer writes,
the sub-commands before the flags (K, A, P1 per chunk and FLAG) and, given
the flags, the rest (P2, V, PV, the refetch queue, the late PV stream and
IMP) in an order that meets the page's rules one command at a time.  Every
descriptor carries FENCE, so that the model runs them in this order.  With
``T' = 0`` the records include the zero word of every head's P-buffer row
and the rest is the one PV of ``n_c = 1``; whether the sequencer fetches a
V chunk for it the page does not say, and the plan fetches none (every
product has ``pq = 0``, so the V buffer's bytes do not matter).
"""

import struct
from dataclasses import dataclass

from . import nh_attn_model as am
from . import nh_desc as d
from . import nh_vec_att as va

MASK_HEADS = 16


@dataclass
class Plan:
    records: list  # (scratchpad address, bytes)
    before_flags: list  # descriptors up to FLAG
    regions: dict  # region name -> scratchpad address
    tp: int
    nc: int
    km: int  # kept-head mask over the heads below H


def _regions(f, cfg, n_kept):
    return {name: f["work"] + off for name, off, _ in am.work_regions(f, cfg, n_kept)}


def plan(f, params, cfg, slot, count, head_mask, job=1):
    """Records and phase-one descriptors of ATTN fields ``f`` (``am.decode``),
    parameter record ``params`` (``am.AttnParams``), keep-list slot byte
    address ``slot`` with its COUNT and HEAD_MASK (None without KL_EN)."""
    h, dim = f["h"], f["dim"]
    rc = am.fetch_rows(cfg)
    t_kept = count if f["kl_tokens"] else f["t"]
    nc = -(-t_kept // rc)
    tp = max(nc, 1) * rc
    km = sum(1 << x for x in range(h) if not f["kl_heads"] or x >= MASK_HEADS
             or head_mask >> x & 1)
    reg = _regions(f, cfg, t_kept)
    qk_rec = b"".join(struct.pack("<iiBb6x", 0, 0, 0, params.q_zp) for _ in range(h))
    pv_rec = b"".join(struct.pack("<iIBB6x", 0, params.out_scale, 0, 0) for _ in range(h))
    records = [(reg["records"], qk_rec), (reg["records"] + 16 * h, pv_rec)]
    if t_kept == 0:
        # A zero word at the start of every head's row of the P buffer, for
        # the one PV of n_c = 1.
        records += [(reg["p"] + x * tp, bytes(8)) for x in range(h)]
    p = Plan(records, [], reg, tp, nc, km)
    p.f, p.params, p.cfg, p.slot, p.t_kept, p.job, p.rc = f, params, cfg, slot, t_kept, job, rc
    p.pruned = f["kl_heads"] and km != (1 << h) - 1
    p.ek = am.k_row_bytes(f)
    p.ks = am.k_row_stride(f)
    out = p.before_flags
    for c in range(nc):
        out.append(_k(p, c))
        out.append(_a(p, c))
        out.append(va.att_vec(job, "att_p1", h, _n_c(p, c), a=reg["score"] + 4 * c * rc,
                              a_stride=4 * tp, p=reg["state"], scale=params.scale, row_mask=km,
                              init=c == 0, fence=True))
    if f["nibble"]:
        out.append(va.att_vec(job, "att_flag", h, 1, p=reg["state"], scale=params.l_thr,
                              row_mask=km, fence=True))
    return p


def _n_c(p, c):
    if p.t_kept == 0:
        return 1
    return min(p.rc, p.t_kept - c * p.rc)


def _kl_hdr(p, tokens=True, heads=False):
    f = p.f
    if not f["kl_en"]:
        return {}
    return dict(kl=f["kl_slot"], kl_tokens=tokens and f["kl_tokens"],
                kl_heads=heads and f["kl_heads"])


def _fetch(p, chan, mem, tstride, elem, width_head, spad, c, pruned, spad_rs=None):
    """A K(c) or V(c) style chunk fetch: ``elem`` bytes per token, or
    ``width_head`` per head in the pruned form; scratchpad row stride
    ``spad_rs`` (``elem`` when None)."""
    spad_rs = elem if spad_rs is None else spad_rs
    f = p.f
    kw = dict(fence=True, max_len=255)
    if f["kl_tokens"]:
        kw.update(gather=True, window=(c * p.rc, p.rc), rows=f["t"])
        base = mem
    else:
        kw.update(rows=_n_c(p, c))
        base = mem + c * p.rc * tstride
    hdr = _kl_hdr(p, tokens=True, heads=pruned)
    if pruned:
        kw.update(planes=f["h"], mem_ps=width_head, spad_ps=width_head)
        return d.dma(p.job, chan, "rd", base, spad, width_head, mem_rs=tstride, spad_rs=spad_rs,
                     **kw, **hdr)
    return d.dma(p.job, chan, "rd", base, spad, elem, mem_rs=tstride, spad_rs=spad_rs, **kw,
                 **hdr)


def _k(p, c):
    f = p.f
    dk = f["dim"] // 2 if f["nibble"] else f["dim"]
    return _fetch(p, f["k_chan"], f["k"], f["k_tstride"], p.ek, dk, _kbuf(p, c), c, p.pruned,
                  spad_rs=p.ks)


def _kbuf(p, b):
    """K buffer ``b mod 2``: it starts at ``(b mod 2)*RC*KS``."""
    return p.regions["k"] + (b % 2) * p.rc * p.ks


def _a(p, c):
    f, reg = p.f, p.regions
    h, dim = f["h"], f["dim"]
    hdr = _kl_hdr(p, tokens=False, heads=p.pruned) if p.pruned else {}
    return d.matmul(p.job, _kbuf(p, c), f["q"], reg["score"] + 4 * c * p.rc,
                    reg["records"], _n_c(p, c), h, h * dim, p.ks, 0, 4 * p.tp, a_signed=True,
                    b_signed=True, out_fmt="int32", bias=False, a_zp=p.params.k_zp & 0xFF,
                    grouped=True, group_k=dim, c_trans=True, a_plane=1 if f["nibble"] else 0,
                    fence=True, **hdr)


def _v(p, c):
    f = p.f
    e = f["h"] * f["dim"]
    spad = p.regions["v"] + (c % 2) * p.rc * e
    return _fetch(p, f["v_chan"], f["v"], f["v_tstride"], e, f["dim"], spad, c, p.pruned)


def _pv(p, c, heads):
    f, reg, par = p.f, p.regions, p.params
    h, dim = f["h"], f["dim"]
    e = h * dim
    n_c = _n_c(p, c)
    last = c >= p.nc - 1
    size = am.out_size(f)
    skip = sum(1 << x for x in range(min(h, MASK_HEADS)) if not heads >> x & 1)
    kw = dict(a_signed=True, b_signed=False, a_zp=par.v_zp & 0xFF, bias=False, grouped=True,
              group_k=n_c, c_trans=True, a_gkmajor=True, a_gstride=dim, b_gstride=True,
              group_skip=skip, fence=True)
    if c > 0:
        kw.update(acc=reg["o_partial"], acc_stride=4 * dim)
    if last:
        fmt = "bf16" if f["out_fmt"] == d.OUT_BF16 else "int8"
        kw.update(out_fmt=fmt, out_signed=f["out_signed"], fp_path=True, imp_head=f["imp"],
                  out_zp=par.out_zp & 0xFF)
        c_addr, c_stride = f["o"], dim * size
    else:
        kw.update(out_fmt="int32")
        c_addr, c_stride = reg["o_partial"], 4 * dim
    return d.matmul(p.job, reg["v"] + (c % 2) * p.rc * e, reg["p"] + c * p.rc, c_addr,
                    reg["records"] + 16 * h, dim, h, h * n_c, e, p.tp, c_stride, **kw)


def _p2(p, rows, mask, row0=0):
    reg, par = p.regions, p.params
    return va.att_vec(p.job, "att_p2", rows, p.t_kept, a=reg["score"] + 4 * row0 * p.tp,
                      a_stride=4 * p.tp, p=reg["state"] + 8 * row0, scale=par.scale,
                      row_mask=mask, c=reg["p"] + row0 * p.tp, c_stride=p.tp, fence=True)


def after_flags(p, flags):
    """The descriptors after FLAG, given the flags ``F`` (0 without NIBBLE)."""
    f, reg, par = p.f, p.regions, p.params
    h, dim = f["h"], f["dim"]
    unflagged = p.km & ~flags
    out = []
    if p.t_kept == 0:
        # No chunk: one PV of n_c = 1 over the zero P words (no V fetch is
        # needed: every product has pq = 0); no IMP.
        return [_pv(p, 0, p.km)] if p.km else []
    if unflagged:
        out.append(_p2(p, h, unflagged))
        for c in range(p.nc):
            out += [_v(p, c), _pv(p, c, unflagged)]
    flagged = [x for x in range(h) if flags >> x & 1]
    for x in flagged:
        for c in range(p.nc):
            spad = _kbuf(p, c)
            half = dim // 2
            kw = dict(fence=True, max_len=255)
            if f["kl_tokens"]:
                kw.update(gather=True, window=(c * p.rc, p.rc), rows=f["t"])
                mem = f["k_lo"] + x * half
            else:
                kw.update(rows=_n_c(p, c))
                mem = f["k_lo"] + x * half + c * p.rc * f["k_tstride"]
            out.append(d.dma(p.job, f["k_chan"], "rd", mem, spad, half, mem_rs=f["k_tstride"],
                             spad_rs=half, **kw, **_kl_hdr(p, tokens=True)))
            out.append(d.matmul(p.job, spad, f["q"] + x * dim, reg["low_score"] + 4 * c * p.rc,
                                reg["records"], _n_c(p, c), 1, dim, half, 0, 4 * p.tp,
                                a_signed=True, b_signed=True, out_fmt="int32", bias=False,
                                grouped=True, group_k=dim, c_trans=True, a_plane=2,
                                fence=True))
        score = reg["score"] + 4 * x * p.tp
        out.append(va.att_vec(p.job, "att_p1", 1, p.t_kept, a=score, a_stride=4 * p.tp,
                              p=reg["state"] + 8 * x, scale=par.scale, row_mask=1, init=True,
                              b=reg["low_score"], b_stride=4 * p.tp, c=score,
                              c_stride=4 * p.tp, fence=True))
        out.append(_p2(p, 1, 1, row0=x))
    if flagged:
        for c in range(p.nc):
            out += [_v(p, c), _pv(p, c, flags)]
    if f["imp"]:
        kl = f["kl_tokens"]
        out.append(va.att_vec(p.job, "att_imp", h, p.t_kept, a=reg["score"], a_stride=4 * p.tp,
                              p=reg["state"], scale=par.scale, row_mask=p.km,
                              b=p.slot + d.KL_HDR_BYTES if kl else None, klist=kl,
                              fence=True))
    return out
