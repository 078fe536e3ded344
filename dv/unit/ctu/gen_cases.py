#!/usr/bin/env python3
# Directed coding-tree cases

import os
import sys

REC_PICTURE, REC_TILES, REC_SLICE = 0x01, 0x03, 0x04
REC_CTU, REC_CU, REC_TU, REC_PCM, REC_CTU_END = 0x10, 0x11, 0x13, 0x15, 0x16
REC_SLICE_END, REC_PICTURE_END = 0x17, 0x18
CTX = {"sao_merge": 0, "sao_type": 1, "split": 2, "tqb": 5, "part": 10, "prev": 14, "chroma": 15, "split_tr": 27,
       "cbf_l": 30, "cbf_c": 32, "qp": 38}


# Pack (value, lsb, width) fields into a record word, the header's type and length first
def pack(*fields, rtype=0, length=0):
    word = rtype | (length << 8)
    for value, lsb, width in fields:
        assert 0 <= value < (1 << width), (value, width)
        word |= value << lsb
    return word


def sx(value, width):
    return value & ((1 << width) - 1)


class Case:
    def __init__(self, name, **pic):
        self.name = name
        self.pic = dict(width=16, height=16, log2_ctb=4, log2_min_cb=3, log2_min_tb=2, log2_max_tb=4, depth_intra=1,
                        bd_y=8, bd_c=8, sao=0, pcm=0, pcm_bd_y=8, pcm_bd_c=8, log2_min_pcm=3, log2_max_pcm=4,
                        tq_bypass=0, sdh=0, ts=0, cu_qp_delta=0, diff_qp_depth=0, chroma=1, ts_max=0, ts_ctx=0,
                        implicit=0, explicit=0)
        self.pic.update(pic)
        self.lines, self.ctu_words, self.segments = [], [], []

    # Add trace lines from words: name+k=v is a regular bin of that context, bBITS bypass bins, TK=v a terminate bin
    # of kind K, Xlog2,cidx,scan[,tqb[,mode]] a transform block of an intra CU whose predModeIntra is mode, and C, I
    # and A lines are passed on as they are. The bins follow ITU-T H.265 clauses 7.3.8 (syntax), 9.3.4.2 (context
    # indices) and 8.4.2 and 8.4.3 (intra modes).
    def bins(self, text):
        for word in text.split():
            if word[0] == "T":
                self.lines.append("T %s %s" % tuple(word[1:].split("=")))
            elif "=" in word:
                name, _, value = word.partition("=")
                base, _, offset = name.partition("+")
                self.lines.append("R %d %s" % (CTX[base] + int(offset or 0), value))
            elif word[0] == "b":
                self.lines += ["B " + bit for bit in word[1:]]
            elif word[0] == "X":
                log2, cidx, scan, tqb, mode = (list(map(int, word[1:].split(","))) + [0, 0])[:5]
                self.lines += [self.block(log2, cidx, scan, tqb, mode), "R 82 1", "B 1", "E"]
            else:
                self.lines.append(word[0] + (" " + word[1:] if word[1:] else ""))

    # Handoff fields of a block of an intra CU (H.265 7.3.8.11), explicit RDPCM being for inter CUs alone
    def block(self, log2, cidx, scan, tqb, mode):
        p = self.pic
        ts_allowed = int(p["ts"] and not tqb and log2 <= p["ts_max"] + 2)
        return "X %d %d %d %d %d %d %d 0 %d" % (log2, cidx, scan, ts_allowed, tqb, p["sdh"], p["ts_ctx"],
                                                int(p["implicit"] and mode in (10, 26)))

    def segment(self, index, qp=30, sao_luma=0, sao_chroma=0):
        self.segments.append(dict(index=index, qp=qp, sao_luma=sao_luma, sao_chroma=sao_chroma))
        self.lines.append("S %d %d 0" % (index, qp))

    # CTU-section records
    def ctu(self, rs, merge_left=0, merge_up=0, type_y=0, type_c=0, comps=()):
        self.ctu_words.append([pack((rs, 20, 18), (merge_left, 48, 1), (merge_up, 49, 1), (type_y, 50, 2),
                                    (type_c, 52, 2), rtype=REC_CTU, length=len(comps))])
        for cidx, band, eo, offsets in comps:
            self.ctu_words[-1].append(pack((cidx, 0, 2), (band, 2, 5), (eo, 7, 2),
                                           *[(sx(off, 8), 16 + 8 * k, 8) for k, off in enumerate(offsets)]))

    # word2 holds IntraPredModeC and intra_chroma_pred_mode of partitions 1 to 3 of a 4:4:4 NxN CU
    def cu(self, x8, y8, log2, modes, part=0, tqb=0, pcm=0, word1=None, word2=None):
        modes = modes * 4 if len(modes) == 1 else modes
        fields = [(x8, 20, 3), (y8, 23, 3), (log2 - 3, 26, 2), (part, 30, 3), (tqb, 33, 1), (pcm, 34, 1), (1, 38, 1)]
        if pcm:
            self.ctu_words.append([pack(*fields, rtype=REC_CU)])
            return
        mode_c, chroma, prev, mpm, rem = word1
        words = [pack(*fields, *[(m, 39 + 6 * k, 6) for k, m in enumerate(modes)], rtype=REC_CU,
                      length=1 if word2 is None else 2),
                 pack((mode_c, 0, 6), (chroma, 6, 3), *[f for k in range(4) for f in (
                     (prev[k], 9 + k, 1), (mpm[k], 13 + 2 * k, 2), (rem[k], 21 + 5 * k, 5))])]
        if word2 is not None:
            modes_c, chromas = word2
            words.append(pack(*[(m, 6 * k, 6) for k, m in enumerate(modes_c)],
                              *[(c, 18 + 3 * k, 3) for k, c in enumerate(chromas)]))
        self.ctu_words.append(words)

    def tu(self, x4, y4, log2, cbf_l, cbf_cb, cbf_cr, chroma, qp_coded=0, qp=0, cb_lower=0, cr_lower=0):
        self.ctu_words.append([pack((x4, 20, 4), (y4, 24, 4), (log2 - 2, 28, 2), (cbf_l, 30, 1), (cbf_cb, 31, 1),
                                    (cbf_cr, 32, 1), (chroma, 33, 1), (qp_coded, 34, 1), (sx(qp, 7), 35, 7),
                                    (cb_lower, 45, 1), (cr_lower, 46, 1), rtype=REC_TU)])

    def pcm_samples(self, cidx, samples):
        for first in range(0, len(samples), 16):
            group = samples[first:first + 16]
            self.ctu_words.append([pack((cidx, 20, 2), (first, 22, 11), (len(group), 33, 5), rtype=REC_PCM,
                                        length=(len(group) + 3) // 4)] +
                                  [sum(v << (16 * j) for j, v in enumerate(group[k:k + 4])) for k in range(0, len(group), 4)])

    def end(self, rs):
        self.ctu_words.append([pack((rs, 20, 18), rtype=REC_CTU_END)])

    def write(self, folder):
        p = self.pic
        w_ctb, h_ctb = [(p[size] + (1 << p["log2_ctb"]) - 1) >> p["log2_ctb"] for size in ("width", "height")]
        words = [pack((p["width"], 20, 14), (p["height"], 34, 13), (p["log2_ctb"], 47, 3), (p["log2_min_cb"], 50, 3),
                      (p["log2_min_tb"], 53, 3), (p["log2_max_tb"], 56, 3), (p["depth_intra"], 59, 3),
                      rtype=REC_PICTURE, length=4),
                 pack((p["bd_y"], 3, 4), (p["bd_c"], 7, 4), (p["sao"], 12, 1), (p["pcm"], 13, 1), (p["pcm_bd_y"], 14, 4),
                      (p["pcm_bd_c"], 18, 4), (p["log2_min_pcm"], 22, 3), (p["log2_max_pcm"], 25, 3),
                      (p["tq_bypass"], 31, 1), (p["sdh"], 32, 1), (p["ts"], 33, 1), (p["cu_qp_delta"], 34, 1),
                      (p["diff_qp_depth"], 35, 2)),
                 pack((w_ctb, 0, 10), (h_ctb, 10, 9), (w_ctb * h_ctb, 19, 18), (p["chroma"], 37, 2), (p["ts_ctx"], 39, 1),
                      (p["implicit"], 40, 1), (p["explicit"], 41, 1), (p["ts_max"], 42, 2)), 0, 0,
                 pack(rtype=REC_TILES, length=1), pack((w_ctb, 16, 16), (h_ctb, 48, 16))]
        for s in self.segments:
            words += [pack((0, 20, 18), (0, 38, 1), (2, 39, 2), (s["sao_luma"], 41, 1), (s["sao_chroma"], 42, 1),
                           (s["qp"], 43, 7), rtype=REC_SLICE, length=3), 0, pack((s["index"], 40, 10)), 0]
        words += ["ctu"] + [w for rec in self.ctu_words for w in rec]
        words += [pack(rtype=REC_SLICE_END, length=1), 0, pack(rtype=REC_PICTURE_END)]
        with open(os.path.join(folder, self.name + ".rec"), "w") as f:
            f.write("# job 0\n" + "".join("# ctu\n" if w == "ctu" else "%016x\n" % w for w in words))
        with open(os.path.join(folder, self.name + ".trace"), "w") as f:
            f.write("# job 0\n" + "".join(line + "\n" for line in self.lines))


def case_split16():
    c = Case("split16")
    c.segment(0)
    c.ctu(0)
    c.bins("C0 I split=1")
    # CU (0,0): 2Nx2N, mpm_idx 0 of {0,1,26} is planar, chroma mode 4
    c.bins("part=1 prev=1 b0 chroma=0 split_tr+2=0 cbf_c=1 cbf_c=0 cbf_l+1=1 X3,0,0 X2,1,0")
    c.cu(0, 0, 3, [0], word1=(0, 4, [1, 0, 0, 0], [0] * 4, [0] * 4))
    c.tu(0, 0, 3, 1, 1, 0, 1)
    # CU (8,0): NxN, modes 1, 13, 26, 34, chroma mode 1 gives 26
    c.bins("part=0 prev=1 prev=0 prev=1 prev=0 b10 b01011 b11 b11111 chroma=1 b01")
    c.bins("cbf_c=0 cbf_c=1 cbf_l=1 X2,0,0 cbf_l=0 cbf_l=1 X2,0,1 cbf_l=0 X2,2,1")
    c.cu(1, 0, 3, [1, 13, 26, 34], part=1, word1=(26, 1, [1, 0, 1, 0], [1, 0, 2, 0], [0, 11, 0, 31]))
    for args in ((2, 0, 2, 1, 0, 0, 0), (3, 0, 2, 0, 0, 0, 0), (2, 1, 2, 1, 0, 0, 0), (3, 1, 2, 0, 0, 1, 1)):
        c.tu(*args)
    # CU (0,8): rem 3 gives mode 5, chroma mode 3 gives DC, split transform tree
    c.bins("part=1 prev=0 b00011 chroma=1 b11 split_tr+2=1 cbf_c=1 cbf_c=1 cbf_l=0 cbf_l=0 cbf_l=0 cbf_l=1")
    c.bins("X2,0,0 X2,1,0 X2,2,0")
    c.cu(0, 1, 3, [5], word1=(1, 3, [0] * 4, [0] * 4, [3, 0, 0, 0]))
    for args in ((0, 2, 2, 0, 0, 0, 0), (1, 2, 2, 0, 0, 0, 0), (0, 3, 2, 0, 0, 0, 0), (1, 3, 2, 1, 1, 1, 1)):
        c.tu(*args)
    # CU (8,8): candidates {5, 26, 0}, mpm_idx 0, chroma mode 4
    c.bins("part=1 prev=1 b0 chroma=0 split_tr+2=0 cbf_c=0 cbf_c=0 cbf_l+1=0 T0=1")
    c.cu(1, 1, 3, [5], word1=(5, 4, [1, 0, 0, 0], [0] * 4, [0] * 4))
    c.tu(2, 2, 3, 0, 0, 0, 1)
    c.end(0)
    return c


def case_pcm():
    c = Case("pcm", width=32, pcm=1, pcm_bd_y=8, pcm_bd_c=7, tq_bypass=1, cu_qp_delta=1, bd_y=10, bd_c=10)
    c.segment(0)
    c.ctu(0)
    c.bins("C0 I split=0 tqb=1 T2=1")
    c.cu(0, 0, 4, [0], tqb=1, pcm=1)
    samples = ([(7 * k + 3) % 256 for k in range(256)], [(5 * k + 1) % 128 for k in range(64)],
               [(11 * k + 9) % 128 for k in range(64)])
    c.lines += ["P 8 %d" % v for v in samples[0]] + ["P 7 %d" % v for v in samples[1] + samples[2]] + ["A"]
    for cidx, values in enumerate(samples):
        c.pcm_samples(cidx, values)
    c.bins("T0=0")
    c.end(0)
    # Second CTU: the PCM neighbor counts as DC, cu_qp_delta of -2
    c.ctu(1)
    c.bins("C1 split=0 tqb=1 T2=0 prev=1 b10 chroma=0 split_tr+1=0 cbf_c=0 cbf_c=0 cbf_l+1=1 qp=1 qp+1=1 qp+1=0 b1")
    c.bins("X4,0,0,1 T0=1")
    c.cu(0, 0, 4, [1], tqb=1, word1=(1, 4, [1, 0, 0, 0], [1, 0, 0, 0], [0] * 4))
    c.tu(0, 0, 4, 1, 0, 0, 1, qp_coded=1, qp=-2)
    c.end(1)
    return c


def case_sao():
    c = Case("sao", width=32, height=32, sao=1, bd_y=10, bd_c=10)
    c.segment(0, sao_luma=1, sao_chroma=1)
    # CTU 0: band luma, edge chroma
    c.bins("C0 I sao_type=1 b0 b11100100 b10 b01010 sao_type=1 b1 b110110100 b11 b0011111010")
    c.ctu(0, type_y=1, type_c=2, comps=((0, 10, 0, (-3, 0, 1, 0)), (1, 0, 3, (2, 2, -1, 0)), (2, 0, 3, (0, 0, -5, -1))))
    c.bins("split=0 prev=1 b0 chroma=0 split_tr+1=0 cbf_c=0 cbf_c=0 cbf_l+1=0 T0=0")
    c.cu(0, 0, 4, [0], word1=(0, 4, [1, 0, 0, 0], [0] * 4, [0] * 4))
    c.tu(0, 0, 4, 0, 0, 0, 1)
    c.end(0)
    # CTU 1: merged left
    c.bins("C1 sao_merge=1 split=0 prev=0 b00000 chroma=0 split_tr+1=0 cbf_c=1 cbf_c=1 cbf_l+1=0 X3,1,0 X3,2,0 T0=0")
    c.ctu(1, merge_left=1)
    c.cu(0, 0, 4, [2], word1=(2, 4, [0] * 4, [0] * 4, [0] * 4))
    c.tu(0, 0, 4, 0, 1, 1, 1)
    c.end(1)
    # CTU 2: no merge, chroma band
    c.bins("C2 sao_merge=0 sao_type=0 sao_type=1 b0 b10101010 b0101 b11111 b0000 b00000")
    c.ctu(2, type_c=1, comps=((1, 31, 0, (1, -1, 1, -1)), (2, 0, 0, (0, 0, 0, 0))))
    c.bins("split=0 prev=1 b11 chroma=0 split_tr+1=0 cbf_c=0 cbf_c=0 cbf_l+1=1 X4,0,0 T0=0")
    c.cu(0, 0, 4, [26], word1=(26, 4, [1, 0, 0, 0], [2, 0, 0, 0], [0] * 4))
    c.tu(0, 0, 4, 1, 0, 0, 1)
    c.end(2)
    # CTU 3: merged up, four 8x8 CUs that all take mode 26
    c.bins("C3 sao_merge=0 sao_merge=1 split=1")
    c.ctu(3, merge_up=1)
    for x8, y8 in ((0, 0), (1, 0), (0, 1), (1, 1)):
        c.bins("part=1 prev=1 b0 chroma=0 split_tr+2=0 cbf_c=0 cbf_c=0 cbf_l+1=0")
        c.cu(x8, y8, 3, [26], word1=(26, 4, [1, 0, 0, 0], [0] * 4, [0] * 4))
        c.tu(2 * x8, 2 * y8, 3, 0, 0, 0, 1)
    c.bins("T0=1")
    c.end(3)
    return c


# IntraPredModeC of a 4:2:2 CU from the mode of Table 8-2, H.265 Table 8-3 as the HM reference software and libx265
# apply it (modes 11 and 14 give 12 and 17)
MAP_422 = [0, 1, 2, 2, 2, 2, 3, 5, 7, 8, 10, 12, 13, 15, 17, 18, 19, 20, 21, 22, 23, 23, 24, 24, 25, 25, 26, 27, 27, 28, 28,
           29, 29, 30, 31]


# Candidate mode list of H.265 8.4.2
def mpm_list(cand_a, cand_b):
    if cand_a == cand_b:
        if cand_a < 2:
            return [0, 1, 26]
        return [cand_a, 2 + (cand_a + 29) % 32, 2 + (cand_a - 2 + 1) % 32]
    third = 0 if 0 not in (cand_a, cand_b) else 1 if 1 not in (cand_a, cand_b) else 26
    return [cand_a, cand_b, third]


# IntraPredModeC from intra_chroma_pred_mode and the luma mode, Table 8-2, then Table 8-3 in 4:2:2
def chroma_mode(code, luma, chroma_format):
    mode = luma if code == 4 else [0, 26, 10, 1][code]
    if code != 4 and mode == luma:
        mode = 34
    return MAP_422[mode] if chroma_format == 2 else mode


# scanIdx of a luma block of 4x4 or 8x8, H.265 7.4.9.11
def scan_idx(mode):
    return 2 if 6 <= mode <= 14 else 1 if 22 <= mode <= 30 else 0


# Luma modes of the picture in 4x4 units, for the candidates of each prediction block
class ModeMap:
    def __init__(self, log2_ctb):
        self.log2_ctb = log2_ctb
        self.modes = {}

    def candidates(self, x, y):
        cand_a = self.modes.get((x - 4, y), 1) if x > 0 else 1
        cand_b = 1 if y % (1 << self.log2_ctb) == 0 else self.modes[(x, y - 4)]
        return cand_a, cand_b

    def fill(self, x, y, size, mode):
        for j in range(y, y + size, 4):
            for i in range(x, x + size, 4):
                self.modes[(i, j)] = mode


# Intra CU whose luma modes, chroma codes and transform tree are given: returns its CU record fields and the bins
# of its intra mode syntax, with partitions in z order
def intra_cu(case, modes_map, x, y, log2, lumas, codes, tqb=0):
    nxn = len(lumas) == 4
    size = (1 << log2) >> nxn
    prev, mpm, rem, bins_flags, bins_rest = [0] * 4, [0] * 4, [0] * 4, [], []
    for k, luma in enumerate(lumas):
        px, py = x + size * (k & 1), y + size * (k >> 1)
        cands = mpm_list(*modes_map.candidates(px, py))
        if luma in cands:
            prev[k], mpm[k] = 1, cands.index(luma)
            bins_rest.append("b" + ["0", "10", "11"][mpm[k]])
        else:
            rem[k] = luma - sum(c < luma for c in cands)
            bins_rest.append("b%s" % format(rem[k], "05b"))
        bins_flags.append("prev=%d" % prev[k])
        modes_map.fill(px, py, size, luma)
    fmt = case.pic["chroma"]
    bins_chroma = ["chroma=0" if code == 4 else "chroma=1 b%s" % format(code, "02b") for code in codes]
    modes_c = [chroma_mode(code, lumas[k if len(codes) == 4 else 0], fmt) for k, code in enumerate(codes)]
    case.bins(" ".join(bins_flags + bins_rest + bins_chroma))
    word2 = (modes_c[1:], codes[1:]) if len(codes) == 4 else None
    ctb = 1 << case.pic["log2_ctb"]
    case.cu(x % ctb >> 3, y % ctb >> 3, log2, lumas, part=int(nxn), tqb=tqb, word1=(modes_c[0], codes[0], prev, mpm, rem),
            word2=word2)
    return modes_c


# 4:2:2: every luma mode with intra_chroma_pred_mode 4, then codes 0 to 3 against matching and other luma modes.
# Each 16x16 CU splits its transform tree once and codes no chroma cbf.
def case_chroma422():
    c = Case("chroma422", width=128, height=128, chroma=2, depth_intra=1)
    c.segment(0)
    modes_map = ModeMap(4)
    pairs = [(luma, 4) for luma in range(35)]
    pairs += [(luma, code) for code in range(4) for luma in (0, 26, 10, 1, 7, 18, 34)][:29]
    for rs, (luma, code) in enumerate(pairs):
        x, y = 16 * (rs % 8), 16 * (rs // 8)
        c.ctu(rs)
        c.bins("C%d%s split=0" % (rs, " I" if rs == 0 else ""))
        intra_cu(c, modes_map, x, y, 4, [luma], [code])
        cbf = [int(rs % 5 == 0), 0, 0, int(rs % 7 == 3)]
        c.bins("split_tr+1=1 cbf_c=0 cbf_c=0")
        for k in range(4):
            c.bins("cbf_l=%d" % cbf[k] + (" X3,0,%d" % scan_idx(luma) if cbf[k] else ""))
        for k in range(4):
            c.tu(2 * (k & 1), 2 * (k >> 1), 3, cbf[k], 0, 0, 1)
        c.bins("T0=%d" % int(rs == len(pairs) - 1))
        c.end(rs)
    return c


# 4:4:4 with 16x16 minimum CUs: NxN CUs with four intra_chroma_pred_mode elements, and 2Nx2N CUs with one
def case_chroma444():
    c = Case("chroma444", width=64, height=48, chroma=3, log2_min_cb=4, depth_intra=0)
    c.segment(0)
    modes_map = ModeMap(4)
    cus = [([0, 1, 26, 10], [4, 4, 4, 4]), ([26, 0, 1, 10], [0, 1, 2, 3]), ([10], [1]), ([1, 34, 2, 18], [3, 2, 1, 0]),
           ([5, 5, 5, 5], [4, 0, 4, 1]), ([26], [4]), ([30, 22, 14, 6], [2, 4, 3, 4]), ([0, 0, 0, 0], [0, 1, 2, 3]),
           ([1, 1, 1, 1], [3, 3, 3, 3]), ([10, 26, 10, 26], [2, 1, 1, 2]), ([33], [3]), ([17, 9, 25, 3], [4, 4, 0, 4])]
    for rs, (lumas, codes) in enumerate(cus):
        x, y = 16 * (rs % 4), 16 * (rs // 4)
        nxn = len(lumas) == 4
        c.ctu(rs)
        c.bins("C%d%s part=%d" % (rs, " I" if rs == 0 else "", int(not nxn)))
        intra_cu(c, modes_map, x, y, 4, lumas, codes)
        c.bins("cbf_c=0 cbf_c=0")
        if nxn:
            cbf = [int(rs % 3 == 0), int(rs % 4 == 1), 0, 1]
            for k in range(4):
                c.bins("cbf_l=%d" % cbf[k] + (" X3,0,%d" % scan_idx(lumas[k]) if cbf[k] else ""))
            for k in range(4):
                c.tu(2 * (k & 1), 2 * (k >> 1), 3, cbf[k], 0, 0, 1)
        else:
            c.bins("cbf_l+1=1 X4,0,0")
            c.tu(0, 0, 4, 1, 0, 0, 1)
        c.bins("T0=%d" % int(rs == len(cus) - 1))
        c.end(rs)
    return c


# PCM samples of one CU, luma then Cb then Cr, with (CbSize / SubWidthC) x (CbSize / SubHeightC) chroma samples
def pcm_cu(c, x, y, log2, salt):
    sub = {1: 2, 2: 1, 3: 0}[c.pic["chroma"]]
    counts = (1 << (2 * log2), 1 << (2 * log2 - sub), 1 << (2 * log2 - sub))
    depths = (c.pic["pcm_bd_y"], c.pic["pcm_bd_c"], c.pic["pcm_bd_c"])
    ctb = 1 << c.pic["log2_ctb"]
    c.cu(x % ctb >> 3, y % ctb >> 3, log2, [0], pcm=1)
    for cidx in range(3):
        values = [(salt + (2 * cidx + 3) * k * k + 7 * k) % (1 << depths[cidx]) for k in range(counts[cidx])]
        c.lines += ["P %d %d" % (depths[cidx], v) for v in values]
        c.pcm_samples(cidx, values)
    c.lines.append("A")


# 4:2:2 PCM: a 16x16 CU, four 8x8 CUs, then an intra CU whose left neighbor counts as DC
def case_pcm422():
    c = Case("pcm422", width=48, height=16, chroma=2, pcm=1, pcm_bd_y=8, pcm_bd_c=6, log2_min_pcm=3, log2_max_pcm=4,
             depth_intra=1)
    c.segment(0)
    modes_map = ModeMap(4)
    c.ctu(0)
    c.bins("C0 I split=0 T2=1")
    pcm_cu(c, 0, 0, 4, 5)
    modes_map.fill(0, 0, 16, 1)
    c.bins("T0=0")
    c.end(0)
    c.ctu(1)
    c.bins("C1 split=1")
    for k in range(4):
        c.bins("part=1 T2=1")
        pcm_cu(c, 16 + 8 * (k & 1), 8 * (k >> 1), 3, 11 * k)
    modes_map.fill(16, 0, 16, 1)
    c.bins("T0=0")
    c.end(1)
    c.ctu(2)
    c.bins("C2 split+1=0 T2=0")
    intra_cu(c, modes_map, 32, 0, 4, [7], [0])
    c.bins("split_tr+1=1 cbf_c=0 cbf_c=0 cbf_l=0 cbf_l=0 cbf_l=0 cbf_l=0 T0=1")
    for k in range(4):
        c.tu(2 * (k & 1), 2 * (k >> 1), 3, 0, 0, 0, 1)
    c.end(2)
    return c


# 4:4:4 PCM at 12 bits: a 32x32 CU with 1024 samples per component, then 8x8 CUs
def case_pcm444():
    c = Case("pcm444", width=64, height=32, log2_ctb=5, chroma=3, bd_y=12, bd_c=12, pcm=1, pcm_bd_y=12, pcm_bd_c=10,
             log2_min_pcm=3, log2_max_pcm=5, log2_max_tb=5, depth_intra=0)
    c.segment(0)
    modes_map = ModeMap(5)
    c.ctu(0)
    c.bins("C0 I split=0 T2=1")
    pcm_cu(c, 0, 0, 5, 3)
    modes_map.fill(0, 0, 32, 1)
    c.bins("T0=0")
    c.end(0)
    c.ctu(1)
    c.bins("C1 split=1 split=1")
    for k in range(4):
        c.bins("part=1 T2=1")
        pcm_cu(c, 32 + 8 * (k & 1), 8 * (k >> 1), 3, 17 * k + 1)
    modes_map.fill(32, 0, 16, 1)
    c.bins("split+1=0 T2=0")
    intra_cu(c, modes_map, 48, 0, 4, [1], [4])
    c.bins("cbf_c=0 cbf_c=0 cbf_l+1=0")
    c.tu(4, 0, 4, 0, 0, 0, 1)
    c.bins("split+1=0 T2=0")
    intra_cu(c, modes_map, 32, 16, 4, [26], [1])
    c.bins("cbf_c=0 cbf_c=0 cbf_l+1=0")
    c.tu(0, 4, 4, 0, 0, 0, 1)
    c.bins("split=0 T2=1")
    pcm_cu(c, 48, 16, 4, 9)
    c.bins("T0=1")
    c.end(1)
    return c


# Transform block word of an intra CU, with the scan of H.265 7.4.9.11 from its predModeIntra
def xblk(c, log2, cidx, mode, tqb=0):
    mode_scan = log2 <= 3 if cidx == 0 else (log2 == 2 or (c.pic["chroma"] == 3 and log2 == 3))
    return "X%d,%d,%d,%d,%d" % (log2, cidx, scan_idx(mode) if mode_scan else 0, tqb, mode)


# 4:2:0 with transform skip up to 8x8, implicit RDPCM and cu_transquant_bypass_flag: a 16x16 CU of mode 10, then NxN
# CUs with mixed modes, a bypassed CU of mode 26 and a CU whose chroma takes mode 10 from intra_chroma_pred_mode 2
def case_tools420():
    c = Case("tools420", width=32, height=16, depth_intra=1, ts=1, ts_max=1, ts_ctx=1, implicit=1, explicit=1,
             tq_bypass=1, sdh=1)
    c.segment(0)
    modes_map = ModeMap(4)
    c.ctu(0)
    c.bins("C0 I split=0 tqb=0")
    mode_c = intra_cu(c, modes_map, 0, 0, 4, [10], [4])[0]
    c.bins("split_tr+1=0 cbf_c=1 cbf_c=1 cbf_l+1=1")
    c.bins(" ".join((xblk(c, 4, 0, 10), xblk(c, 3, 1, mode_c), xblk(c, 3, 2, mode_c))))
    c.tu(0, 0, 4, 1, 1, 1, 1)
    c.bins("T0=0")
    c.end(0)
    c.ctu(1)
    c.bins("C1 split=1 tqb=0 part=0")
    lumas = [10, 26, 1, 34]
    mode_c = intra_cu(c, modes_map, 16, 0, 3, lumas, [1])[0]
    c.bins("cbf_c=1 cbf_c=1")
    for luma in lumas:
        c.bins("cbf_l=1 " + xblk(c, 2, 0, luma))
    c.bins(xblk(c, 2, 1, mode_c) + " " + xblk(c, 2, 2, mode_c))
    for k in range(4):
        c.tu(k & 1, k >> 1, 2, 1, int(k == 3), int(k == 3), int(k == 3))
    c.bins("tqb=1 part=1")
    mode_c = intra_cu(c, modes_map, 24, 0, 3, [26], [0], tqb=1)[0]
    c.bins("split_tr+2=0 cbf_c=1 cbf_c=0 cbf_l+1=1 " + xblk(c, 3, 0, 26, 1) + " " + xblk(c, 2, 1, mode_c, 1))
    c.tu(2, 0, 3, 1, 1, 0, 1)
    c.bins("tqb=0 part=1")
    mode_c = intra_cu(c, modes_map, 16, 8, 3, [9], [2])[0]
    c.bins("split_tr+2=0 cbf_c=0 cbf_c=1 cbf_l+1=1 " + xblk(c, 3, 0, 9) + " " + xblk(c, 2, 2, mode_c))
    c.tu(0, 2, 3, 1, 0, 1, 1)
    c.bins("tqb=0 part=0")
    mode_c = intra_cu(c, modes_map, 24, 8, 3, [18, 26, 10, 2], [4])[0]
    c.bins("cbf_c=1 cbf_c=0 cbf_l=0 cbf_l=1 %s cbf_l=1 %s cbf_l=0 %s" % (xblk(c, 2, 0, 26), xblk(c, 2, 0, 10),
                                                                      xblk(c, 2, 1, mode_c)))
    for k, cbf in enumerate((0, 1, 1, 0)):
        c.tu(2 + (k & 1), 2 + (k >> 1), 2, cbf, int(k == 3), 0, int(k == 3))
    c.bins("T0=1")
    c.end(1)
    return c


# 4:2:2 with transform skip up to 8x8 and implicit RDPCM: chroma modes that Table 8-3 keeps at 10 and 26, chroma mode 34
# (from a request for 26 or 10 that equals the luma mode) mapped to 31, and modes next to 10 and 26
def case_tools422():
    c = Case("tools422", width=48, height=16, chroma=2, depth_intra=0, ts=1, ts_max=1, implicit=1)
    c.segment(0)
    modes_map = ModeMap(4)
    c.ctu(0)
    c.bins("C0 I split=0")
    mode_c = intra_cu(c, modes_map, 0, 0, 4, [26], [1])[0]
    c.bins("cbf_c=1 cbf_c=1 cbf_c=1 cbf_c=0 cbf_l+1=1")
    c.bins(" ".join((xblk(c, 4, 0, 26), xblk(c, 3, 1, mode_c), xblk(c, 3, 1, mode_c), xblk(c, 3, 2, mode_c))))
    c.tu(0, 0, 4, 1, 1, 1, 1, cb_lower=1)
    c.bins("T0=0")
    c.end(0)
    ctus = [[([10], 4), ([1], 1), ([10, 11, 25, 27], 4), ([10], 2)],
            [([0], 2), ([26], 4), ([26, 24, 28, 10], 2), ([24], 4)]]
    for n, cus in enumerate(ctus):
        rs = n + 1
        c.ctu(rs)
        c.bins("C%d split%s=1" % (rs, "+1" if n else ""))
        for k, (lumas, code) in enumerate(cus):
            x8, y8 = k & 1, k >> 1
            c.bins("part=%d" % int(len(lumas) == 1))
            mode_c = intra_cu(c, modes_map, 16 * rs + 8 * x8, 8 * y8, 3, lumas, [code])[0]
            if len(lumas) == 1:
                c.bins("cbf_c=1 cbf_c=1 cbf_c=1 cbf_c=1 cbf_l+1=1 " + xblk(c, 3, 0, lumas[0]))
                c.bins(" ".join(xblk(c, 2, cidx, mode_c) for cidx in (1, 1, 2, 2)))
                c.tu(2 * x8, 2 * y8, 3, 1, 1, 1, 1, cb_lower=1, cr_lower=1)
            else:
                c.bins("cbf_c=1 cbf_c=0 cbf_c=0 cbf_c=1")
                for luma in lumas:
                    c.bins("cbf_l=1 " + xblk(c, 2, 0, luma))
                c.bins(xblk(c, 2, 1, mode_c) + " " + xblk(c, 2, 2, mode_c))
                for j in range(4):
                    last = int(j == 3)
                    c.tu(2 * x8 + (j & 1), 2 * y8 + (j >> 1), 2, 1, last, 0, last, cr_lower=last)
        c.bins("T0=%d" % int(rs == 2))
        c.end(rs)
    return c


# 4:4:4 with transform skip up to 16x16, every tool on: 16x16 blocks in all components, NxN CUs with four chroma modes
# of which some are 10 or 26, and 8x8 chroma blocks that take their scan from the chroma mode
def case_tools444():
    c = Case("tools444", width=48, height=16, chroma=3, depth_intra=0, ts=1, ts_max=2, ts_ctx=1, implicit=1, explicit=1)
    c.segment(0)
    modes_map = ModeMap(4)

    def ctu16(rs, split_word, luma, code):
        c.ctu(rs)
        c.bins("C%d %s" % (rs, split_word))
        mode_c = intra_cu(c, modes_map, 16 * rs, 0, 4, [luma], [code])[0]
        c.bins("cbf_c=1 cbf_c=1 cbf_l+1=1 " + " ".join(xblk(c, 4, cidx, luma if cidx == 0 else mode_c)
                                                       for cidx in range(3)))
        c.tu(0, 0, 4, 1, 1, 1, 1)
        c.bins("T0=%d" % int(rs == 2))
        c.end(rs)

    ctu16(0, "I split=0", 26, 4)
    c.ctu(1)
    c.bins("C1 split=1")
    cus = [([10, 26, 1, 34], [4, 4, 0, 2], (1, 1)), ([10], [1], (1, 0)), ([26, 26, 26, 26], [1, 3, 4, 2], (1, 1)),
           ([18], [4], (0, 1))]
    for k, (lumas, codes, (cbf_cb, cbf_cr)) in enumerate(cus):
        x8, y8 = k & 1, k >> 1
        c.bins("part=%d" % int(len(lumas) == 1))
        modes_c = intra_cu(c, modes_map, 16 + 8 * x8, 8 * y8, 3, lumas, codes)
        c.bins("cbf_c=%d cbf_c=%d" % (cbf_cb, cbf_cr))
        if len(lumas) == 1:
            cbf_l = int(cbf_cb == 1)
            c.bins("cbf_l+1=%d" % cbf_l)
            if cbf_l:
                c.bins(xblk(c, 3, 0, lumas[0]))
            c.bins(" ".join(xblk(c, 3, cidx, modes_c[0]) for cidx, cbf in ((1, cbf_cb), (2, cbf_cr)) if cbf))
            c.tu(2 * x8, 2 * y8, 3, cbf_l, cbf_cb, cbf_cr, 1)
        else:
            for j in range(4):
                c.bins("cbf_c+1=1 cbf_c+1=1 cbf_l=1 " + " ".join(
                    xblk(c, 2, cidx, lumas[j] if cidx == 0 else modes_c[j]) for cidx in range(3)))
                c.tu(2 * x8 + (j & 1), 2 * y8 + (j >> 1), 2, 1, 1, 1, 1)
    c.bins("T0=0")
    c.end(1)
    ctu16(2, "split+1=0", 34, 3)
    return c


# 4:4:4 with transform skip up to 32x32: one 32x32 CU of mode 26 whose three blocks may all be skipped
def case_tools444big():
    c = Case("tools444big", width=32, height=32, log2_ctb=5, chroma=3, log2_max_tb=5, depth_intra=0, ts=1, ts_max=3,
             implicit=1)
    c.segment(0)
    modes_map = ModeMap(5)
    c.ctu(0)
    c.bins("C0 I split=0")
    mode_c = intra_cu(c, modes_map, 0, 0, 5, [26], [4])[0]
    c.bins("cbf_c=1 cbf_c=1 cbf_l+1=1 " + " ".join(xblk(c, 5, cidx, 26 if cidx == 0 else mode_c) for cidx in range(3)))
    c.tu(0, 0, 5, 1, 1, 1, 1)
    c.bins("T0=1")
    c.end(0)
    return c


if __name__ == "__main__":
    folder = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(folder, exist_ok=True)
    for make in (case_split16, case_pcm, case_sao, case_chroma422, case_chroma444, case_pcm422, case_pcm444,
                 case_tools420, case_tools422, case_tools444, case_tools444big):
        case = make()
        case.write(folder)
        print("wrote case %s (%d trace lines)" % (case.name, len(case.lines)))
