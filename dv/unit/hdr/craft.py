# Header case crafting

import random
import re

ALIGN = ('rbsp_stop_one_bit', 'rbsp_alignment_zero_bit', 'alignment_bit_equal_to_one', 'alignment_bit_equal_to_zero')
BASE = ('craft_base', 'testsrc2=size=320x256:rate=25', 4, 'ctu=32:slices=2:bframes=0:ref=3:repeat-headers=1')
REFS = ('craft_refs', 'testsrc2=size=256x192:rate=25', 5, 'ctu=64:bframes=0:ref=3:weightp=1')
RPS_END = ['long_term_ref_pics_present_flag', 'num_long_term_sps', 'num_long_term_pics', 'slice_temporal_mvp_enabled_flag',
           'slice_sao_luma_flag', 'num_ref_idx_active_override_flag', 'slice_qp_delta']
LIST_END = ['mvd_l1_zero_flag', 'cabac_init_flag', 'collocated_from_l0_flag', 'collocated_ref_idx',
            'luma_log2_weight_denom', 'five_minus_max_num_merge_cand']


def ue(v):
    return '0' * ((v + 1).bit_length() - 1) + format(v + 1, 'b')


def se(v):
    return ue(2 * v - 1 if v > 0 else -2 * v)


def un(v, n):
    return format(v, '0%db' % n)


# Read fields from words 'name=value': eN is ue(N), sN is se(N), W'N is N in W bits, else the bits
def F(text):
    if not isinstance(text, str):
        return list(text)
    out = []
    for word in text.split():
        name, value = word.split('=')
        if value[0] in 'es':
            bits = (ue if value[0] == 'e' else se)(int(value[1:]))
        elif "'" in value:
            bits = un(int(value.split("'")[1]), int(value.split("'")[0]))
        else:
            bits = value
        out.append((name, bits))
    return out


# Split a trace_headers log into NAL units of (name, value, bit position, bits)
def parse_trace(text):
    units, current, packets = [], None, False
    for line in text.splitlines():
        line = re.sub(r'^\[trace_headers @ 0x[0-9a-f]+\] ', '', line)
        packets = packets or line.startswith('Packet:')
        m = re.match(r'^(\d+)\s+(\S+)\s+([01]+) = (-?\d+)$', line) if packets else None
        if not m:
            continue
        if m[2] == 'forbidden_zero_bit' and m[1] == '0':
            current = []
            units.append(current)
        if current is not None:
            current.append((m[2], int(m[4]), int(m[1]), m[3]))
    return units


# RBSP bytes of a NAL unit and the raw address of each
def rbsp_map(data, start, end):
    out, addrs, zeros = [], [], 0
    for a in range(start, end):
        if zeros >= 2 and data[a] == 3:
            zeros = 0
            continue
        out.append(data[a])
        addrs.append(a)
        zeros = zeros + 1 if data[a] == 0 else 0
    return out, addrs


def add_ep(data):
    out, zeros = bytearray(), 0
    for b in data:
        if zeros >= 2 and b <= 3:
            out.append(3)
            zeros = 0
        out.append(b)
        zeros = zeros + 1 if b == 0 else 0
    return bytes(out)


def to_bytes(bits):
    return bytes(int(bits[i:i + 8], 2) for i in range(0, len(bits), 8))


def nal_type(nal):
    return (nal[0] >> 1) & 0x3F


# Pair the NAL units of each access unit, as the model splits them, with their traces
def stream_aus(data, units, jobs):
    traced = iter(units)
    aus = []
    for start, length in jobs:
        group = []
        for nal in re.split(b'\x00\x00\x01', data[start:start + length])[1:]:
            nal = nal.rstrip(b'\x00')
            unit = next(traced)
            if unit[1][1] != nal_type(nal):
                raise SystemExit('trace and stream disagree in the access unit at byte %d' % start)
            group.append((nal, unit, None))
        aus.append(group)
    if next(traced, None) is not None:
        raise SystemExit('the trace holds more NAL units than the stream')
    return aus


class Nal:
    """Editable field list of one NAL unit; the slice data after the last field is kept."""

    def __init__(self, nal, unit):
        bits = ''.join(format(b, '08b') for b in rbsp_map(nal, 0, len(nal))[0])
        self.rest = bits[unit[-1][2] + len(unit[-1][3]):]
        self.f = [[f[0], f[1], f[3]] for f in unit if f[0] not in ALIGN]
        self.cut = None

    def names(self):
        return [f[0].split('[')[0] for f in self.f]

    def index(self, name, start=0):
        return self.names().index(name, start)

    def has(self, name):
        return name in self.names()

    def value(self, name):
        return self.f[self.index(name)][1]

    def set(self, text):
        for name, bits in F(text):
            self.f[self.index(name)][2] = bits

    def insert(self, at, items):
        self.f[at:at] = [[n, None, b] for n, b in F(items)]

    def after(self, name, items):
        self.insert(self.index(name) + 1, items)

    def before(self, name, items):
        self.insert(self.index(name), items)

    def first_of(self, names, start=0):
        return min([self.index(n, start) for n in names if n in self.names()[start:]] or [len(self.f)])

    def delete(self, start, stop):
        del self.f[start:stop]

    def replace(self, start, stop, items):
        self.delete(start, stop)
        self.insert(start, items)

    def bytes(self):
        bits = ''.join(f[2] for f in self.f)
        if self.cut is None:
            return add_ep(to_bytes(bits + '1' + '0' * ((7 - len(bits)) % 8) + self.rest))
        # Cut inside the named field, so that its last bit lies past the NAL end
        end = sum(len(f[2]) for f in self.f[:self.index(self.cut) + 1])
        return add_ep(to_bytes(bits[:(end - 1) // 8 * 8]))


# Apply passes of (kind, fn(Nal, access unit, position among units of that kind)) in turn
def edit(aus, *passes):
    for kind, fn in passes:
        out = []
        for a, au in enumerate(aus):
            group, count = [], 0
            for nal, unit, damage in au:
                t = nal_type(nal)
                if (kind == 'slice' and t < 32) or t == kind:
                    n = Nal(nal, unit)
                    fn(n, a, count)
                    count += 1
                    group.append((n.bytes(), None, damage))
                else:
                    group.append((nal, unit, damage))
            out.append(group)
        aus = out
    return aus


# Apply fn(Nal) to the k-th unit of a kind in one access unit and keep the first count access units
def edit_au(aus, kind, fn, au=0, k=0, count=2):
    return edit(aus[:count], (kind, lambda n, a, i: fn(n) if (a, i) == (au, k) else None))


def setter(text):
    return lambda n: n.set(text)


def adder(anchor, items, sets=''):
    return lambda n: (n.set(sets), n.after(anchor, items))


# Syntax structures

def scaling_list_bits(rng):
    bits = []
    for size_id in range(4):
        for matrix_id in range(0, 6, 3 if size_id == 3 else 1):
            choice = rng.randrange(3)
            limit = matrix_id // 3 if size_id == 3 else matrix_id
            if choice == 0 and limit > 0:
                bits += F('scaling_list_pred_mode_flag=0 scaling_list_pred_matrix_id_delta=e%d' % rng.randint(1, limit))
            elif choice == 1:
                bits += F('scaling_list_pred_mode_flag=0 scaling_list_pred_matrix_id_delta=e0')
            else:
                bits += F('scaling_list_pred_mode_flag=1')
                nxt = 8
                if size_id > 1:
                    dc = rng.randint(-7, 40)
                    bits += F('scaling_list_dc_coef_minus8=s%d' % dc)
                    nxt = dc + 8
                for _ in range(16 if size_id == 0 else 64):
                    delta = rng.randint(max(-8, 1 - nxt), min(8, 255 - nxt))
                    nxt += delta
                    bits += F('scaling_list_delta_coef=s%d' % delta)
    return bits


# Scaling lists predicted from the defaults up to one explicit list
def default_scaling_bits(stop_size, stop_matrix, explicit):
    bits = []
    for size_id in range(4):
        for matrix_id in range(0, 6, 3 if size_id == 3 else 1):
            if (size_id, matrix_id) == (stop_size, stop_matrix):
                return bits + F('scaling_list_pred_mode_flag=1') + F(explicit)
            bits += F('scaling_list_pred_mode_flag=0 scaling_list_pred_matrix_id_delta=e0')
    return bits


def st_rps_bits(neg, pos):
    text = 'num_negative_pics=e%d num_positive_pics=e%d' % (len(neg), len(pos))
    text += ''.join(' delta_poc_s0_minus1=e%d used_by_curr_pic_s0_flag=%d' % (d - 1, u) for d, u in neg)
    return F(text + ''.join(' delta_poc_s1_minus1=e%d used_by_curr_pic_s1_flag=%d' % (d - 1, u) for d, u in pos))


def inter_rps_bits(sign, abs_delta, flags, delta_idx=None):
    text = 'inter_ref_pic_set_prediction_flag=1' + (' delta_idx_minus1=e%d' % (delta_idx - 1) if delta_idx else '')
    text += ' delta_rps_sign=%d abs_delta_rps_minus1=e%d' % (sign, abs_delta - 1)
    return F(text + ''.join(' used_by_curr_pic_flag=%d' % u + ('' if u else ' use_delta_flag=%d' % d) for u, d in flags))


# Flag pairs of a predicted set, one per reference entry and a last one for the reference picture itself
def rps_flags(pairs):
    return [pairs.get(i, (0, 0)) for i in range(16)]


# Replace the short-term sets of an SPS, and add long-term pictures from (LSB, used) pairs
def sps_sets(n, sets, lt=None):
    n.replace(n.index('num_short_term_ref_pic_sets'), n.index('long_term_ref_pics_present_flag'),
              F('num_short_term_ref_pic_sets=e%d' % len(sets)) + [b for s in sets for b in F(s)])
    if lt is not None:
        lsb = n.value('log2_max_pic_order_cnt_lsb_minus4') + 4
        n.set('long_term_ref_pics_present_flag=1')
        n.after('long_term_ref_pics_present_flag', 'num_long_term_ref_pics_sps=e%d' % len(lt) + ''.join(
            " lt_ref_pic_poc_lsb_sps=%d'%d used_by_curr_pic_lt_sps_flag=%d" % (lsb, v, u) for v, u in lt))


def set_rps(n, items):
    start = n.index('short_term_ref_pic_set_sps_flag')
    n.replace(start, n.first_of(RPS_END, start), items)


def replace_entries(n, items):
    start = n.first_of(['num_entry_point_offsets', 'slice_segment_header_extension_length'])
    n.replace(start, n.first_of(['slice_segment_header_extension_length'], start), items)


def tiles_pps(items, sets='tiles_enabled_flag=1 entropy_coding_sync_enabled_flag=0'):
    return lambda n, *_: (n.set(sets), n.after('entropy_coding_sync_enabled_flag', items))


def tiles(cols, rows, across, widths=(), heights=()):
    text = 'num_tile_columns_minus1=e%d num_tile_rows_minus1=e%d uniform_spacing_flag=%d' % (cols, rows, not (widths or heights))
    text += ''.join(' column_width_minus1=e%d' % w for w in widths) + ''.join(' row_height_minus1=e%d' % h for h in heights)
    return text + ' loop_filter_across_tiles_enabled_flag=%d' % across


def dbk(beta, tc, override=1):
    return ('deblocking_filter_override_enabled_flag=%d pps_deblocking_filter_disabled_flag=0 pps_beta_offset_div2=s%d '
            'pps_tc_offset_div2=s%d' % (override, beta, tc))


# List modification of each list whose flag on(x) is set, entry i pointing to (i + shift(x)) mod NumPicTotalCurr
def list_mod(n, nref, on, shift):
    used = sum(f[1] for f in n.f if f[0].startswith('used_by_curr_pic_s') and f[1] is not None)
    items = []
    for x in range(len(nref) if used > 1 else 0):
        items += [('ref_pic_list_modification_flag_l%d' % x, un(on(x), 1))]
        items += [('list_entry_l%d' % x, un((i + shift(x)) % used, (used - 1).bit_length())) for i in range(nref[x] * on(x))]
    n.insert(n.first_of(LIST_END), items)


def crafted(encode, out):
    rng = random.Random(7)
    base = encode(out, *BASE)
    cases = []

    # Tiles with uniform spacing and entry points
    cases.append(edit(base, (34, tiles_pps(tiles(2, 1, 0))), ('slice', lambda n, *_: replace_entries(
        n, "num_entry_point_offsets=e2 offset_len_minus1=e3 entry_point_offset_minus1=4'4 entry_point_offset_minus1=4'6"))))

    # Explicit tile sizes, one entry point past the NAL end
    def tiles_slice(n, a, k):
        replace_entries(n, 'num_entry_point_offsets=e4 offset_len_minus1=e15' + ''.join(
            " entry_point_offset_minus1=16'%d" % (60000 if (a, k, i) == (2, 1, 3) else i) for i in range(4)))
    cases.append(edit(base, (34, tiles_pps(tiles(2, 1, 1, (2, 3), (1,)))), ('slice', tiles_slice)))

    # Dependent segments, extra header bits, output flag and header extension
    def dep_slice(n, a, k):
        first = n.value('first_slice_segment_in_pic_flag')
        dependent = (a, k) in ((1, 1), (3, 0))
        if (a, k) == (3, 0):
            n.set('first_slice_segment_in_pic_flag=0')
            n.after('slice_pic_parameter_set_id', "slice_segment_address=7'0")
            first = 0
        if not first:
            n.before('slice_segment_address', 'dependent_slice_segment_flag=%d' % dependent)
        if dependent:
            n.delete(n.index('slice_type'), n.first_of(['num_entry_point_offsets', 'slice_segment_header_extension_length']))
        else:
            n.before('slice_type', 'slice_reserved_flag=1 slice_reserved_flag=0')
            n.after('slice_type', 'pic_output_flag=1')
        n.insert(len(n.f), 'slice_segment_header_extension_length=e3' + " slice_segment_header_extension_data_byte=8'165" * 3)
    cases.append(edit(base, (34, lambda n, *_: n.set(
        "dependent_slice_segments_enabled_flag=1 output_flag_present_flag=1 num_extra_slice_header_bits=3'2 "
        "slice_segment_header_extension_present_flag=1")), ('slice', dep_slice)))

    # Long-term pictures and reference picture sets in the SPS
    lsb = {}

    def lt_sps(n, a, k):
        lsb['bits'] = n.value('log2_max_pic_order_cnt_lsb_minus4') + 4
        sps_sets(n, [st_rps_bits([(1, 1), (3, 0)], [(2, 1)]), inter_rps_bits(1, 1, [(1, 1), (0, 1), (1, 1), (0, 0)]),
                     inter_rps_bits(0, 2, [(1, 1), (1, 1), (0, 1), (1, 1)]),
                     F('inter_ref_pic_set_prediction_flag=0') + st_rps_bits([(1, 1)], [])], [(3, 1), (9, 0), (12, 1)])

    def lt_slice(n, a, k):
        if not n.has('short_term_ref_pic_set_sps_flag'):
            return
        if a % 2:
            rps = F("short_term_ref_pic_set_sps_flag=1 short_term_ref_pic_set_idx=2'%d" % (a % 4))
        else:
            rps = F('short_term_ref_pic_set_sps_flag=0') + inter_rps_bits(1, 2, [(1, 1), (0, 1)], delta_idx=1)
        set_rps(n, rps + F("num_long_term_sps=e2 num_long_term_pics=e1 lt_idx_sps=2'1 delta_poc_msb_present_flag=0 "
                           "lt_idx_sps=2'2 delta_poc_msb_present_flag=1 delta_poc_msb_cycle_lt=e1 poc_lsb_lt=%d'5 "
                           "used_by_curr_pic_lt_flag=1 delta_poc_msb_present_flag=1 delta_poc_msb_cycle_lt=e2" % lsb['bits']))
    cases.append(edit(base, (33, lt_sps), ('slice', lt_slice)))

    # Explicit and predicted scaling lists, chroma QP offsets, deblocking override
    def scl_sps(n, a, k):
        n.set('scaling_list_enabled_flag=1')
        if n.has('sps_scaling_list_data_present_flag'):
            n.delete(n.index('sps_scaling_list_data_present_flag'), n.index('amp_enabled_flag'))
        n.after('scaling_list_enabled_flag', F('sps_scaling_list_data_present_flag=1') + scaling_list_bits(rng))

    def scl_pps(n, a, k):
        n.set('pps_slice_chroma_qp_offsets_present_flag=1 pps_loop_filter_across_slices_enabled_flag=1')
        if n.value('deblocking_filter_control_present_flag'):
            return
        n.set('deblocking_filter_control_present_flag=1')
        n.after('deblocking_filter_control_present_flag', dbk(2, -1))
        if a == 2:
            n.set('pps_scaling_list_data_present_flag=1')
            n.after('pps_scaling_list_data_present_flag', scaling_list_bits(rng))
        elif n.value('pps_scaling_list_data_present_flag'):
            raise ValueError('unexpected PPS scaling lists')

    def scl_slice(n, a, k):
        override = ('1 slice_deblocking_filter_disabled_flag=0 slice_beta_offset_div2=s-3 slice_tc_offset_div2=s4'
                    if k == 1 else '0')
        n.after('slice_qp_delta', 'slice_cb_qp_offset=s3 slice_cr_qp_offset=s-2 deblocking_filter_override_flag=%s '
                'slice_loop_filter_across_slices_enabled_flag=%d' % (override, k % 2))
    cases.append(edit(base, (33, scl_sps), (34, scl_pps), ('slice', scl_slice)))

    # Deblocking and loop filter fields inferred from the PPS, which only the first access unit carries
    def dbk_pps(n, a, k):
        n.set('pps_loop_filter_across_slices_enabled_flag=1')
        start = n.index('deblocking_filter_control_present_flag') + 1
        n.replace(start, n.first_of(['pps_scaling_list_data_present_flag'], start), dbk(4, -3))
        n.set('deblocking_filter_control_present_flag=1')

    def dbk_slice(n, a, k):
        n.f = [f for f in n.f if f[0] not in ('deblocking_filter_override_flag', 'slice_deblocking_filter_disabled_flag',
                                              'slice_beta_offset_div2', 'slice_tc_offset_div2',
                                              'slice_loop_filter_across_slices_enabled_flag')]
        sao = any(n.has(x) and n.value(x) for x in ('slice_sao_luma_flag', 'slice_sao_chroma_flag'))
        disabled = k == 0 and a % 2 == 0
        items = 'deblocking_filter_override_flag=%d' % (k == 0)
        if k == 0:
            items += ' slice_deblocking_filter_disabled_flag=%d' % disabled
            items += '' if disabled else ' slice_beta_offset_div2=s-2 slice_tc_offset_div2=s1'
        if sao or not disabled:
            items += ' slice_loop_filter_across_slices_enabled_flag=0'
        n.after('slice_cr_qp_offset' if n.has('slice_cr_qp_offset') else 'slice_qp_delta', items)
    cases.append(edit(base, (34, dbk_pps), ('slice', dbk_slice)))

    # Short-term sets of 15 entries, the most a DPB of 16 allows, and predicted sets that keep the reference picture
    full = ([(1, 1)] * 2 + [(1, 0)] * 6, [(1, 0)] * 7)

    def rps_sps(n, a, k):
        n.set('sps_max_dec_pic_buffering_minus1=e15')
        sps_sets(n, [st_rps_bits(*full), inter_rps_bits(0, 1, rps_flags({1: (1, 1), 2: (1, 1), 3: (0, 1), 8: (0, 1),
                                                                           15: (0, 1)})),
                     F('inter_ref_pic_set_prediction_flag=0') + st_rps_bits([(1, 1)] * 2 + [(1, 0)] * 8, [(1, 0)] * 5),
                     inter_rps_bits(1, 1, rps_flags({0: (1, 1), 15: (1, 1), 1: (0, 1), 11: (0, 1)}))])

    def rps_slice(n, a, k):
        if not n.has('short_term_ref_pic_set_sps_flag'):
            return
        if a <= 4:
            set_rps(n, "short_term_ref_pic_set_sps_flag=1 short_term_ref_pic_set_idx=2'%d" % (a - 1))
        elif a == 5:
            set_rps(n, F('short_term_ref_pic_set_sps_flag=0 inter_ref_pic_set_prediction_flag=0') + st_rps_bits(*full))
        else:
            set_rps(n, F('short_term_ref_pic_set_sps_flag=0') + inter_rps_bits(
                1, 2, rps_flags({0: (1, 1), 8: (1, 1), 15: (1, 1), 10: (0, 1)}), delta_idx=4))
    cases.append(edit(encode(out, 'craft_rps', 'testsrc2=size=256x128:rate=25', 7,
                             'ctu=32:slices=2:bframes=0:ref=3:repeat-headers=1'), (33, rps_sps), ('slice', rps_slice)))

    # Reference list modification
    def mod_slice(n, a, k):
        if n.value('slice_type') != 2:
            nref = n.value('num_ref_idx_l0_active_minus1') if n.has('num_ref_idx_l0_active_minus1') else 0
            list_mod(n, [nref + 1], lambda x: 1, lambda x: 1)
    cases.append(edit(encode(out, *REFS), (34, lambda n, *_: n.set('lists_modification_present_flag=1')),
                      ('slice', mod_slice)))
    return cases


# Rich header syntax: sub-layers, VUI with HRD, weighted prediction, reference lists

def sub_layer_ptl_bits(flags):
    text = ''.join(' sub_layer_profile_present_flag=%d sub_layer_level_present_flag=%d' % f for f in flags)
    text += ' reserved_zero_2bits=00' * (8 - len(flags) if flags else 0)
    for i, (profile, level) in enumerate(flags):
        if profile:
            text += " sub_layer_profile_space=00 sub_layer_tier_flag=0 sub_layer_profile_idc=5'%d" % (1 + i % 2)
            text += ''.join(' sub_layer_profile_compatibility_flag=%d' % (j in (1, 2)) for j in range(32))
            text += ' sub_layer_source_flags=1001 sub_layer_reserved_bits=%s sub_layer_inbld_flag=0' % ('0' * 43)
        text += " sub_layer_level_idc=8'%d" % (60 + 3 * i) if level else ''
    return F(text)


# hrd_parameters with common information; layers holds (fixed_general, fixed_cvs, low_delay, cpb_cnt)
def hrd_bits(layers, nal, vcl, sub_pic):
    text = 'nal_hrd_parameters_present_flag=%d vcl_hrd_parameters_present_flag=%d' % (nal, vcl)
    if nal or vcl:
        text += ' sub_pic_hrd_params_present_flag=%d' % sub_pic
        text += (" tick_divisor_minus2=8'90 du_cpb_removal_delay_increment_length_minus1=5'7 "
                 "sub_pic_cpb_params_in_pic_timing_sei_flag=1 dpb_output_delay_du_length_minus1=5'9" if sub_pic else '')
        text += " bit_rate_scale=4'2 cpb_size_scale=4'3" + (" cpb_size_du_scale=4'4" if sub_pic else '')
        text += (" initial_cpb_removal_delay_length_minus1=5'23 au_cpb_removal_delay_length_minus1=5'15 "
                 "dpb_output_delay_length_minus1=5'4")
    for fixed_general, fixed_cvs, low_delay, cpb_cnt in layers:
        text += ' fixed_pic_rate_general_flag=%d' % fixed_general
        text += '' if fixed_general else ' fixed_pic_rate_within_cvs_flag=%d' % fixed_cvs
        text += ' elemental_duration_in_tc_minus1=e1' if fixed_general or fixed_cvs else ' low_delay_hrd_flag=%d' % low_delay
        text += '' if low_delay else ' cpb_cnt_minus1=e%d' % cpb_cnt
        for j in [j for present in (nal, vcl) if present for j in range(1 if low_delay else cpb_cnt + 1)]:
            text += ' bit_rate_value_minus1=e%d cpb_size_value_minus1=e%d' % (5000 + j, 9000 + 7 * j)
            text += ' cpb_size_du_value_minus1=e%d bit_rate_du_value_minus1=e%d' % (300 + j, 700 + j) if sub_pic else ''
            text += ' cbr_flag=%d' % (j % 2)
    return F(text)


# vui_parameters: variant 0 codes every optional part, 1 some of them, 2 almost none
def vui_bits(variant, layers):
    full, some = variant == 0, variant != 2
    text = 'aspect_ratio_info_present_flag=%d' % some
    text += " aspect_ratio_idc=8'%d" % (255 if full else 3) if some else ''
    text += " sar_width=16'40 sar_height=16'33" if full else ''
    text += ' overscan_info_present_flag=%d' % full + (' overscan_appropriate_flag=1' if full else '')
    text += ' video_signal_type_present_flag=%d' % some
    if some:
        text += " video_format=3'2 video_full_range_flag=%d colour_description_present_flag=%d" % (full, full)
        text += " colour_primaries=8'9 transfer_characteristics=8'16 matrix_coeffs=8'9" if full else ''
    text += ' chroma_loc_info_present_flag=%d' % full
    text += ' chroma_sample_loc_type_top_field=e2 chroma_sample_loc_type_bottom_field=e4' if full else ''
    text += ' neutral_chroma_indication_flag=0 field_seq_flag=0 frame_field_info_present_flag=0'
    text += ' default_display_window_flag=%d' % some
    text += (' def_disp_win_left_offset=e2 def_disp_win_right_offset=e4 def_disp_win_top_offset=e0 '
             'def_disp_win_bottom_offset=e6' if some else '')
    text += (" vui_timing_info_present_flag=1 vui_num_units_in_tick=32'1001 vui_time_scale=32'60000 "
             "vui_poc_proportional_to_timing_flag=%d" % full)
    text += ' vui_num_ticks_poc_diff_one_minus1=e1' if full else ''
    bits = F(text + ' vui_hrd_parameters_present_flag=1') + hrd_bits(layers, full, some, full)
    text = 'bitstream_restriction_flag=%d' % some
    if some:
        text += (' tiles_fixed_structure_flag=0 motion_vectors_over_pic_boundaries_flag=1 restricted_ref_pic_lists_flag=%d '
                 'min_spatial_segmentation_idc=e0 max_bytes_per_pic_denom=e2 max_bits_per_min_cu_denom=e1 '
                 'log2_max_mv_length_horizontal=e15 log2_max_mv_length_vertical=e15' % full)
    return bits + F(text)


# Give an SPS sub-layers with their own profile, level and ordering information, and a new VUI
def sub_layer_sps(n, variant):
    flags = [[(1, 1), (0, 1), (1, 0)], [(0, 0), (1, 1), (0, 0), (0, 1), (1, 0), (1, 1)], []][variant]
    layers = [[(1, 1, 0, 1), (0, 1, 0, 0), (0, 0, 1, 0), (0, 0, 0, 2)], [(0, 0, 0, 1)] + [(1, 1, 0, 0)] * 6,
              [(1, 1, 0, 0)]][variant]
    n.set("sps_max_sub_layers_minus1=3'%d sps_temporal_id_nesting_flag=1" % len(flags))
    n.after('general_level_idc', sub_layer_ptl_bits(flags))
    dec = n.value('sps_max_dec_pic_buffering_minus1')
    n.replace(n.index('sps_sub_layer_ordering_info_present_flag'), n.index('log2_min_luma_coding_block_size_minus3'),
              'sps_sub_layer_ordering_info_present_flag=%d' % (variant != 1) + ''.join(
                  ' sps_max_dec_pic_buffering_minus1=e%d sps_max_num_reorder_pics=e0 sps_max_latency_increase_plus1=e%d'
                  % (dec, i) for i in range(len(flags) + 1 if variant != 1 else 1)))
    vui(n, vui_bits(variant, layers[:len(flags) + 1]))
    if variant == 1:
        # Multilayer extension flag, which a Main decoder ignores
        n.set('sps_extension_present_flag=1')
        n.after('sps_extension_present_flag', 'sps_extension_flags=01000000 inter_view_mv_vert_constraint_flag=0')


def vui(n, items):
    at = n.index('vui_parameters_present_flag') + 1
    n.replace(at, n.index('sps_extension_present_flag'), items)
    n.set('vui_parameters_present_flag=1')


def pwt_bits(rng, nrefs, ld, cd, edge=False):
    bits = F('luma_log2_weight_denom=e%d delta_chroma_log2_weight_denom=s%d' % (ld, cd - ld))
    for x, count in enumerate(nrefs):
        lflags = [(i + x) % 2 == 0 or edge for i in range(count)]
        cflags = [(i + x) % 3 != 1 or edge for i in range(count)]
        bits += [('luma_weight_l%d_flag' % x, un(f, 1)) for f in lflags]
        bits += [('chroma_weight_l%d_flag' % x, un(f, 1)) for f in cflags]
        for i in range(count):
            if lflags[i]:
                w, o = (127, -128) if edge else (rng.randint(-20, 20), rng.randint(-30, 30))
                bits += F('delta_luma_weight_l%d=s%d luma_offset_l%d=s%d' % (x, w, x, o))
            for j in range(2 if cflags[i] else 0):
                w, o = ((-128, 511) if j else (127, -512)) if edge else (rng.randint(-20, 20), rng.randint(-100, 100))
                bits += F('delta_chroma_weight_l%d=s%d delta_chroma_offset_l%d=s%d' % (x, w, x, o))
    return bits


# num_ref_idx_lX_active_minus1 + 1 of a slice, from its override or the PPS defaults
def active_refs(n, defaults, lists):
    return [n.value('num_ref_idx_l%d_active_minus1' % x) + 1 if n.has('num_ref_idx_l%d_active_minus1' % x)
            else defaults[x] + 1 for x in range(lists)]


def pps_defaults(n, defaults):
    defaults[:] = [n.value('num_ref_idx_l0_default_active_minus1'), n.value('num_ref_idx_l1_default_active_minus1')]


def replace_pwt(n, bits):
    n.replace(n.index('luma_log2_weight_denom'), n.index('five_minus_max_num_merge_cand'), bits)


def syntax(encode, out):
    rng = random.Random(11)
    defaults = [0, 0]
    base = encode(out, *BASE)
    cases = [edit(base, (33, lambda n, a, k: sub_layer_sps(n, a % 3)))]

    # Weighted prediction in P slices, with values at the edges of their ranges
    def pwt_p(n, a, k):
        if n.has('luma_log2_weight_denom'):
            replace_pwt(n, pwt_bits(rng, active_refs(n, defaults, 1), 6 - a % 2, 4 + a % 3, edge=a == 3))
    cases.append(edit(encode(out, *REFS), (34, lambda n, *_: pps_defaults(n, defaults)), ('slice', pwt_p)))

    # B slices: weighted prediction of both lists, list modification of both lists, CABAC init and collocated list 1
    def bi_pps(n, a, k):
        pps_defaults(n, defaults)
        n.set('lists_modification_present_flag=1 cabac_init_present_flag=1')

    def bi_slice(n, a, k):
        kind = n.value('slice_type')
        if kind == 2:
            return
        nref = active_refs(n, defaults, 2 if kind == 0 else 1)
        list_mod(n, nref, lambda x: (a + x) % 2 == 0, lambda x: x)
        n.insert(n.first_of(LIST_END[2:]), 'cabac_init_flag=%d' % (a % 2))
        if kind == 0 and n.has('collocated_from_l0_flag') and nref[1] > 1:
            n.set('collocated_from_l0_flag=0')
            if n.has('collocated_ref_idx'):
                n.set('collocated_ref_idx=e%d' % (nref[1] - 1))
            else:
                n.after('collocated_from_l0_flag', 'collocated_ref_idx=e%d' % (nref[1] - 1))
        if n.has('luma_log2_weight_denom'):
            replace_pwt(n, pwt_bits(rng, nref, 3 + a % 4, 2 + a % 5))
    cases.append(edit(encode(out, 'craft_bi', 'testsrc2=size=256x128:rate=25', 7,
                             'ctu=32:bframes=2:b-adapt=0:b-pyramid=0:ref=2:weightp=1:weightb=1:repeat-headers=1'),
                      (34, bi_pps), ('slice', bi_slice)))

    # Tile rows without tile columns, with explicit row heights
    def rows_slice(n, a, k):
        replace_entries(n, 'num_entry_point_offsets=e%d' % k + (' offset_len_minus1=e7' if k else '') + ''.join(
            " entry_point_offset_minus1=8'%d" % (9 + i) for i in range(k)))
    cases.append(edit(base, (34, tiles_pps(tiles(0, 2, 1, (), (2, 1)))), ('slice', rows_slice)))
    return cases


# Illegal values, cut units and units the header path skips, each followed by access units that recover

def errors(encode, out):
    cases = []
    add = cases.append
    base = encode(out, *BASE)
    refs = encode(out, *REFS)
    three = [st_rps_bits([(1, 1)], []), inter_rps_bits(1, 1, [(1, 1), (0, 1)]),
             F('inter_ref_pic_set_prediction_flag=0') + st_rps_bits([(1, 1), (1, 0)], [])]
    lt3 = [(3, 1), (9, 1), (12, 1)]

    # SPS: a sub-layer count out of range before the SPS id, so no slot changes, and values out of range
    for text in ("sps_max_sub_layers_minus1=3'7", 'pic_width_in_luma_samples=e0', 'pic_height_in_luma_samples=e0',
                 'pic_width_in_luma_samples=e328', 'pic_height_in_luma_samples=e264', 'bit_depth_luma_minus8=e9',
                 'bit_depth_chroma_minus8=e5', 'log2_max_pic_order_cnt_lsb_minus4=e13',
                 'log2_min_luma_coding_block_size_minus3=e4', 'log2_diff_max_min_luma_coding_block_size=e3',
                 'log2_min_luma_transform_block_size_minus2=e2', 'log2_diff_max_min_luma_transform_block_size=e4',
                 'max_transform_hierarchy_depth_inter=e4', 'max_transform_hierarchy_depth_intra=e4',
                 'log2_min_luma_coding_block_size_minus3=e0 log2_diff_max_min_luma_coding_block_size=e0 '
                 'log2_diff_max_min_luma_transform_block_size=e1', 'num_short_term_ref_pic_sets=e65'):
        add(edit_au(base, 33, setter(text)))
    pcm = ["pcm_sample_bit_depth_luma_minus1=4'7", "pcm_sample_bit_depth_chroma_minus1=4'7",
           'log2_min_pcm_luma_coding_block_size_minus3=e1', 'log2_diff_max_min_pcm_luma_coding_block_size=e1',
           'pcm_loop_filter_disabled_flag=1']
    for i, bad in ((0, "4'8"), (1, "4'8"), (2, 'e3'), (3, 'e2'), (None, '')):
        items = ' '.join(p if j != i else p.split('=')[0] + '=' + bad for j, p in enumerate(pcm))
        add(edit_au(base, 33, adder('pcm_enabled_flag', items, 'pcm_enabled_flag=1')))
    add(edit_au(base, 33, lambda n: sps_sets(n, [st_rps_bits([(1, 1)], [])], lt=[(v, 1) for v in range(33)])))
    add(edit_au(base, 33, lambda n: sps_sets(n, [st_rps_bits([(40001, 1)], [])])))
    for size, explicit in ((2, 'scaling_list_dc_coef_minus8=s248'), (2, 'scaling_list_dc_coef_minus8=s-8'),
                           (0, 'scaling_list_delta_coef=s-129')):
        add(edit_au(base, 33, adder('scaling_list_enabled_flag', F('sps_scaling_list_data_present_flag=1') +
                                    default_scaling_bits(size, 0, explicit), 'scaling_list_enabled_flag=1')))
    add(edit_au(base, 33, adder('sps_extension_present_flag', 'sps_extension_flags=10000000 sps_range_extension_flags=000000001',
                                'sps_extension_present_flag=1')))
    add(edit_au(base, 33, lambda n: vui(n, vui_bits(2, [(0, 0, 0, 32)]))))

    # PPS values out of range
    for text in ('init_qp_minus26=s-51', 'init_qp_minus26=s26', 'pps_cb_qp_offset=s13', 'pps_cr_qp_offset=s-13',
                 'log2_parallel_merge_level_minus2=e5', 'pps_seq_parameter_set_id=e16', 'pps_pic_parameter_set_id=e64'):
        add(edit_au(base, 34, setter(text)))
    for items in (dbk(7, 0, 0), dbk(0, -7)):
        add(edit_au(base, 34, adder('deblocking_filter_control_present_flag', items,
                                    'deblocking_filter_control_present_flag=1')))
    for items in (tiles(10, 0, 1), tiles(2, 0, 1, (5, 5)), tiles(1, 0, 1, (600,)), tiles(0, 1, 1, (), (8,))):
        add(edit_au(base, 34, adder('entropy_coding_sync_enabled_flag', items, 'tiles_enabled_flag=1')))
    add(edit_au(base, 34, adder('pps_scaling_list_data_present_flag', default_scaling_bits(
        1, 2, 'scaling_list_delta_coef=s128'), 'pps_scaling_list_data_present_flag=1')))
    add(edit_au(base, 34, adder('pps_extension_present_flag', 'pps_extension_flags=00010000', 'pps_extension_present_flag=1')))

    # Slice segment header values out of range, each marking one segment bad
    def override(n):
        if not n.has('num_ref_idx_l0_active_minus1'):
            n.set('num_ref_idx_active_override_flag=1')
            n.after('num_ref_idx_active_override_flag', 'num_ref_idx_l0_active_minus1=e0')
        n.set('num_ref_idx_l0_active_minus1=e15')
    for fn in (override, setter('collocated_ref_idx=e7'), setter('five_minus_max_num_merge_cand=e5'),
               setter('slice_qp_delta=s26'), setter('slice_qp_delta=s-27')):
        add(edit_au(base, 'slice', fn, au=3, count=4))

    # Slice chroma QP offsets and deblocking, with the PPS that enables them
    def chroma_pps(n, *_):
        n.set('pps_slice_chroma_qp_offsets_present_flag=1 deblocking_filter_control_present_flag=1')
        n.after('deblocking_filter_control_present_flag', dbk(1, -1))
    for bad in ('s13 slice_cr_qp_offset=s0 deblocking_filter_override_flag=0',
                's0 slice_cr_qp_offset=s-13 deblocking_filter_override_flag=0',
                's0 slice_cr_qp_offset=s0 deblocking_filter_override_flag=1 slice_deblocking_filter_disabled_flag=0 '
                'slice_beta_offset_div2=s-7 slice_tc_offset_div2=s0',
                's0 slice_cr_qp_offset=s0 deblocking_filter_override_flag=1 slice_deblocking_filter_disabled_flag=0 '
                'slice_beta_offset_div2=s0 slice_tc_offset_div2=s7'):
        good = 's%d slice_cr_qp_offset=s%d deblocking_filter_override_flag=1 slice_deblocking_filter_disabled_flag=1'
        add(edit(base[:1], (34, chroma_pps), ('slice', lambda n, a, k, bad=bad: n.after(
            'slice_qp_delta', 'slice_cb_qp_offset=' + (bad if (a, k) == (0, 0) else good % (k, -k))))) + [base[1]])

    # Entry points and slice header extension
    add(edit_au(base, 'slice', setter('offset_len_minus1=e32'), au=1, count=3))
    add(edit_au(base, 'slice', lambda n: replace_entries(n, 'num_entry_point_offsets=e9'), au=1, count=3))

    def ext_slice(n, a, k):
        count = 257 if (a, k) == (0, 1) else 1
        n.insert(len(n.f), 'slice_segment_header_extension_length=e%d' % count +
                 " slice_segment_header_extension_data_byte=8'90" * count)
    add(edit(base[:1], (34, lambda n, *_: n.set('slice_segment_header_extension_present_flag=1')),
             ('slice', ext_slice)) + [base[1]])

    # Short-term and long-term sets in slice headers
    for rps in ("short_term_ref_pic_set_sps_flag=1 short_term_ref_pic_set_idx=2'3",
                F('short_term_ref_pic_set_sps_flag=0') + inter_rps_bits(1, 1, [(1, 1), (1, 1)], delta_idx=4),
                F('short_term_ref_pic_set_sps_flag=0 inter_ref_pic_set_prediction_flag=0') + st_rps_bits([(40001, 1)], []),
                "short_term_ref_pic_set_sps_flag=1 short_term_ref_pic_set_idx=2'0 num_long_term_sps=e4 num_long_term_pics=e0",
                "short_term_ref_pic_set_sps_flag=1 short_term_ref_pic_set_idx=2'0 num_long_term_sps=e1 num_long_term_pics=e0 "
                "lt_idx_sps=2'3 delta_poc_msb_present_flag=0"):
        def rps_slice(n, a, k, rps=rps):
            if (a, k) == (1, 0):
                set_rps(n, rps)
            elif n.has('short_term_ref_pic_set_sps_flag'):
                set_rps(n, "short_term_ref_pic_set_sps_flag=1 short_term_ref_pic_set_idx=2'0 num_long_term_sps=e0 "
                           "num_long_term_pics=e0")
        add(edit(base[:3], (33, lambda n, *_: sps_sets(n, three, lt3)), ('slice', rps_slice)))

    # Predicted set of 16 pictures, past any DPB but within the 16 derived pictures the header path takes, and sets
    # predicted from it that keep the reference picture. Entry 16 of the reference list is then its own picture, whose
    # index wraps to entry 0 in four bits.
    full = ([(1, 1)] * 2 + [(1, 0)] * 6, [(1, 0)] * 7)
    keep = [(1, 1)] + [(0, 0)] * 4 + [(0, 1)] + [(0, 0)] * 10 + [(1, 1)]
    wide = [st_rps_bits(*full), inter_rps_bits(1, 8, [(1, 1)] * 16), inter_rps_bits(1, 1, keep)]

    def wide_sps(n, *_):
        n.set('sps_max_dec_pic_buffering_minus1=e15')
        sps_sets(n, wide)

    def wide_slice(n, a, k):
        if not n.has('short_term_ref_pic_set_sps_flag'):
            return
        if a <= 2:
            set_rps(n, "short_term_ref_pic_set_sps_flag=1 short_term_ref_pic_set_idx=2'%d" % a)
        else:
            set_rps(n, F('short_term_ref_pic_set_sps_flag=0') + inter_rps_bits(1, 3, keep, delta_idx=2))
    add(edit(base, (33, wide_sps), ('slice', wide_slice)))

    # Weighted prediction values out of range
    defaults = [0, 0]
    for text in ('e8 delta_chroma_log2_weight_denom=s0', 'e7 delta_chroma_log2_weight_denom=s1',
                 'e2 delta_chroma_log2_weight_denom=s-3',
                 'e6 delta_chroma_log2_weight_denom=s0 luma_weight_l0_flag=1 chroma_weight_l0_flag=0 delta_luma_weight_l0=s128',
                 'e6 delta_chroma_log2_weight_denom=s0 luma_weight_l0_flag=1 chroma_weight_l0_flag=0 delta_luma_weight_l0=s0 '
                 'luma_offset_l0=s-129',
                 'e6 delta_chroma_log2_weight_denom=s0 luma_weight_l0_flag=0 chroma_weight_l0_flag=1 '
                 'delta_chroma_weight_l0=s-129',
                 'e6 delta_chroma_log2_weight_denom=s0 luma_weight_l0_flag=0 chroma_weight_l0_flag=1 delta_chroma_weight_l0=s0 '
                 'delta_chroma_offset_l0=s512'):
        def bad_pwt(n, a, k, text=text):
            if a == 1 and n.has('luma_log2_weight_denom'):
                n.set('num_ref_idx_active_override_flag=1')
                if not n.has('num_ref_idx_l0_active_minus1'):
                    n.after('num_ref_idx_active_override_flag', 'num_ref_idx_l0_active_minus1=e0')
                n.set('num_ref_idx_l0_active_minus1=e0')
                if n.has('collocated_ref_idx'):
                    n.delete(n.index('collocated_ref_idx'), n.index('collocated_ref_idx') + 1)
                replace_pwt(n, 'luma_log2_weight_denom=' + text)
        add(edit(refs[:3], (34, lambda n, *_: pps_defaults(n, defaults)), ('slice', bad_pwt)))

    # Units cut inside a header, each failing its access unit
    def cut(name, change=None):
        return lambda n: (change and change(n), setattr(n, 'cut', name))
    scaling = adder('scaling_list_enabled_flag', F('sps_scaling_list_data_present_flag=1') +
                    default_scaling_bits(1, 0, 'scaling_list_delta_coef=s3 ' * 64), 'scaling_list_enabled_flag=1')
    for name, change in (('sub_layer_level_idc', lambda n: sub_layer_sps(n, 0)),
                         ('bit_rate_du_value_minus1', lambda n: sub_layer_sps(n, 0)),
                         ('vui_time_scale', lambda n: sub_layer_sps(n, 1)),
                         ('lt_ref_pic_poc_lsb_sps', lambda n: sps_sets(n, three, lt3)),
                         ('abs_delta_rps_minus1', lambda n: sps_sets(n, three)), ('scaling_list_delta_coef', scaling)):
        add(edit_au(base, 33, cut(name, change)))
    add(edit_au(base, 34, cut('column_width_minus1', adder('entropy_coding_sync_enabled_flag',
                                                           tiles(2, 1, 1, (300, 2), (2,)), 'tiles_enabled_flag=1'))))
    for name in ('delta_poc_s0_minus1', 'entry_point_offset_minus1'):
        add(edit_au(base, 'slice', cut(name), au=1, count=3))
    add(edit_au(refs, 'slice', cut('luma_log2_weight_denom'), au=1, count=3))

    # Tiles with wavefronts, which Main and Main 10 exclude
    add(edit_au(base, 34, adder('entropy_coding_sync_enabled_flag', tiles(2, 1, 0),
                                'tiles_enabled_flag=1 entropy_coding_sync_enabled_flag=1')))

    # A unit of another layer, which the header path skips
    layered = list(base[0])
    at = next(i for i, (nal, _, _) in enumerate(layered) if nal_type(nal) == 34)
    layered.insert(at + 1, (bytes([layered[at][0][0], (1 << 3) | (layered[at][0][1] & 7)]) + b'\xff\xff\xff\x80', None, None))
    add([layered, list(base[1])])
    return cases


# A unit that ends inside its two NAL unit header bytes, then access units that recover
def short(encode, out):
    base = encode(out, *BASE)
    return [[[(b'\x40', None, None)] + list(base[0]), list(base[1])], [list(base[0]), list(base[1])]]


# Format range extension streams: 4:2:2 and 4:4:4 at 8, 10 and 12 bits, every range extension tool off

REXT_PARAMS = 'qp=22:ctu=32:bframes=0:ref=2:weightp=1:slices=2:repeat-headers=1'
REXT_FORMATS = [('422_8', 'yuv422p'), ('444_8', 'yuv444p'), ('422_10', 'yuv422p10le'), ('444_10', 'yuv444p10le'),
                ('422_12', 'yuv422p12le'), ('444_12', 'yuv444p12le')]

# 4:2:0 above 8 bits, for the bypass alignment sets
DEEP_FORMATS = [('420_10', 'yuv420p10le'), ('420_12', 'yuv420p12le')]

SPS_RANGE = ['transform_skip_rotation_enabled_flag', 'transform_skip_context_enabled_flag', 'implicit_rdpcm_enabled_flag',
             'explicit_rdpcm_enabled_flag', 'extended_precision_processing_flag', 'intra_smoothing_disabled_flag',
             'high_precision_offsets_enabled_flag', 'persistent_rice_adaptation_enabled_flag',
             'cabac_bypass_alignment_enabled_flag']
PPS_RANGE = ['log2_max_transform_skip_block_size_minus2', 'cross_component_prediction_enabled_flag',
             'chroma_qp_offset_list_enabled_flag', 'log2_sao_offset_scale_luma', 'log2_sao_offset_scale_chroma']


def rext_encode(encode, out, name):
    fmt = dict(REXT_FORMATS + DEEP_FORMATS)[name]
    return encode(out, 'rext_' + name, 'testsrc2=size=96x64:rate=25', 3, REXT_PARAMS, '-pix_fmt ' + fmt)


def sps_range_items(flags=(0,) * 9, others='0000', extra=''):
    return ('sps_range_extension_flag=1 sps_multilayer_extension_flag=%s sps_3d_extension_flag=%s '
            'sps_scc_extension_flag=%s sps_extension_4bits=%s ' % (others[0], others[1], others[2], '0000') +
            ' '.join('%s=%d' % (name, f) for name, f in zip(SPS_RANGE, flags)) + extra)


def pps_range_items(ts, values=(0, 0, 0, 0, 0), scc=0, extra=''):
    kinds = ['e', '', '', 'e', 'e']
    items = ['%s=%s%d' % (name, kind, v) for name, kind, v in zip(PPS_RANGE, kinds, values) if ts or name != PPS_RANGE[0]]
    items.insert(len(items) - 2, extra)
    return ('pps_range_extension_flag=1 pps_multilayer_extension_flag=0 pps_3d_extension_flag=0 '
            'pps_scc_extension_flag=%d pps_extension_4bits=0000 ' % scc + ' '.join(i for i in items if i))


def add_sps_extension(items):
    return lambda n: (n.set('sps_extension_present_flag=1'), n.after('sps_extension_present_flag', items))


def add_pps_extension(items, sets=''):
    return lambda n: (n.set('pps_extension_present_flag=1 ' + sets), n.after('pps_extension_present_flag', items))


def at_first(fn):
    return lambda n, a, k: fn(n) if (a, k) == (0, 0) else None


def rext(encode, out):
    bases = {name: rext_encode(encode, out, name) for name, _ in REXT_FORMATS}
    cases = [bases[name] for name, _ in REXT_FORMATS]

    # 4:4:4 at 12 bits with PCM at 12 and 11 bits, both range extensions present with every tool off, transform
    # skip on and init_qp_minus26 at -50, with each slice QP kept
    def qp_slice(n, a, k):
        n.set('slice_qp_delta=s%d' % (n.value('slice_qp_delta') + 50))
    cases.append(edit(bases['444_12'], (33, lambda n, *_: (
        n.set('pcm_enabled_flag=1'), n.after('pcm_enabled_flag', "pcm_sample_bit_depth_luma_minus1=4'11 "
                                                               "pcm_sample_bit_depth_chroma_minus1=4'10 "
                                                               "log2_min_pcm_luma_coding_block_size_minus3=e1 "
                                                               "log2_diff_max_min_pcm_luma_coding_block_size=e1 "
                                                               "pcm_loop_filter_disabled_flag=1"),
        add_sps_extension(sps_range_items())(n))), (34, lambda n, *_: (
            n.set('init_qp_minus26=s-50 transform_skip_enabled_flag=1'),
            add_pps_extension(pps_range_items(1))(n))), ('slice', qp_slice)))

    # 4:2:2 at 12 bits with SliceQpY at -20, below the Main 10 range
    cases.append(edit(bases['422_12'], (34, lambda n, *_: n.set('init_qp_minus26=s-50')),
                      ('slice', lambda n, *_: n.set('slice_qp_delta=s4'))))

    # 4:2:2 at 10 bits with the range extension and the multilayer extension, and a PPS range extension
    # without transform skip
    cases.append(edit(bases['422_10'], (33, lambda n, *_: add_sps_extension(
        sps_range_items(others='100', extra=' inter_view_mv_vert_constraint_flag=0'))(n)),
        (34, lambda n, *_: add_pps_extension(pps_range_items(0))(n))))
    return cases


# Each rejection of the format range extensions in an IDR access unit, then the same access unit unchanged, which
# recovers
def rext_errors(encode, out):
    base = rext_encode(encode, out, '422_12')[:1] * 2
    cases = []
    add = cases.append
    for text in ('chroma_format_idc=e0', 'bit_depth_luma_minus8=e5', 'bit_depth_chroma_minus8=e5',
                 'bit_depth_luma_minus8=e9', 'bit_depth_chroma_minus8=e9'):
        add(edit(base, (33, at_first(setter(text)))))
    add(edit(rext_encode(encode, out, '444_8')[:1] * 2, (33, at_first(setter('separate_colour_plane_flag=1')))))
    add(edit(rext_encode(encode, out, '422_10')[:1] * 2, (33, at_first(adder(
        'pcm_enabled_flag', "pcm_sample_bit_depth_luma_minus1=4'10 pcm_sample_bit_depth_chroma_minus1=4'9 "
        "log2_min_pcm_luma_coding_block_size_minus3=e1 log2_diff_max_min_pcm_luma_coding_block_size=e0 "
        "pcm_loop_filter_disabled_flag=0", 'pcm_enabled_flag=1')))))
    for i in SPS_REFUSED:
        add(edit(base, (33, at_first(add_sps_extension(sps_range_items([int(j == i) for j in range(9)]))))))
        add(edit(base, (33, at_first(add_sps_extension(sps_range_items(ts_flags([RICE, i])))))))
        add(edit(base, (33, at_first(add_sps_extension(sps_range_items(ts_flags([BYPASS_ALIGN, i])))))))
        add(edit(base, (33, at_first(add_sps_extension(sps_range_items(ts_flags(TS_SPS + [i])))))))
        add(edit(base, (33, at_first(add_sps_extension(sps_range_items(ts_flags(TS_SPS + [RICE, BYPASS_ALIGN, i])))))))
    add(edit(base, (33, at_first(add_sps_extension(sps_range_items(others='001'))))))
    add(edit(base, (34, at_first(setter('init_qp_minus26=s-51')))))
    add(edit(base, (34, lambda n, *_: n.set('init_qp_minus26=s-50')), ('slice', lambda n, a, k: n.set(
        'slice_qp_delta=s%d' % (-1 if a == 0 else 4)))))
    for values, ts, extra in (((4, 0, 0, 0, 0), 1, ''), ((31, 0, 0, 0, 0), 1, ''), ((2, 1, 0, 0, 0), 1, ''),
                              ((0, 1, 0, 0, 0), 0, ''),
                              ((0, 0, 1, 0, 0), 0, 'diff_cu_chroma_qp_offset_depth=e0 chroma_qp_offset_list_len_minus1=e0 '
                                                   'cb_qp_offset_list=s1 cr_qp_offset_list=s-1'),
                              ((0, 0, 0, 1, 0), 0, ''), ((0, 0, 0, 0, 1), 1, '')):
        add(edit(base, (34, at_first(add_pps_extension(pps_range_items(ts, values, extra=extra),
                                                       'transform_skip_enabled_flag=%d' % ts)))))
    add(edit(base, (34, at_first(add_pps_extension(pps_range_items(0, scc=1))))))

    # A transform skip size out of range beside an SPS with every transform-skip tool on
    add(edit(base, (33, lambda n, *_: add_sps_extension(sps_range_items(ts_flags(TS_SPS)))(n)),
             (34, at_first(add_pps_extension(pps_range_items(1, (4, 0, 0, 0, 0)), 'transform_skip_enabled_flag=1')))))
    return cases


# Transform-skip tools, persistent Rice adaptation and bypass alignment of the range extensions, decoded rather than
# refused

TS_SPS = [0, 1, 2, 3, 5]
RICE = 7
BYPASS_ALIGN = 8
SPS_REFUSED = [4, 6]

# Picture record fields of the decoded tools: word, lowest bit, width
TS_RECORD = {'transform_skip_context_enabled_flag': (2, 39, 1), 'implicit_rdpcm_enabled_flag': (2, 40, 1),
             'explicit_rdpcm_enabled_flag': (2, 41, 1), 'log2_max_transform_skip_block_size_minus2': (2, 42, 2),
             'persistent_rice_adaptation_enabled_flag': (2, 44, 1), 'cabac_bypass_alignment_enabled_flag': (2, 45, 1),
             'transform_skip_rotation_enabled_flag': (4, 6, 1), 'intra_smoothing_disabled_flag': (4, 7, 1)}


def ts_flags(indices):
    return [int(j in indices) for j in range(9)]


# Picture record values of the tools for SPS flags (None without the extension) and a PPS transform skip size
def ts_values(flags, size=0):
    values = dict.fromkeys(TS_RECORD, 0)
    for name, flag in zip(SPS_RANGE, flags or [0] * 9):
        if name in values:
            values[name] = flag
    values['log2_max_transform_skip_block_size_minus2'] = size
    return values


# Parameter-set edits of one access unit: SPS range flags or None, PPS transform skip flag, and the PPS range
# extension's transform skip size or None without the extension
def ts_sps(flags):
    return (lambda n: None) if flags is None else add_sps_extension(sps_range_items(flags))


def ts_pps(ts, size):
    if size is None:
        return setter('transform_skip_enabled_flag=%d' % ts)
    return add_pps_extension(pps_range_items(ts, (size, 0, 0, 0, 0)), 'transform_skip_enabled_flag=%d' % ts)


# Access units edited with per-unit settings of (SPS flags, PPS transform skip flag, size), each applied to the
# parameter sets that the unit carries, and the record values each unit's picture gets from the sets in force
def ts_case(aus, settings):
    def sps(n, a, k):
        ts_sps(settings[a][0])(n)

    def pps(n, a, k):
        ts_pps(*settings[a][1:])(n)
    values, flags, ts, size = [], None, 0, None
    for a, au in enumerate(aus[:len(settings)]):
        kinds = [nal_type(nal) for nal, _, _ in au]
        flags = settings[a][0] if 33 in kinds else flags
        ts, size = settings[a][1:] if 34 in kinds else (ts, size)
        values.append(ts_values(flags, size if ts and size is not None else 0))
    return edit(aus[:len(settings)], (33, sps), (34, pps)), values


def first(au, kind):
    return next(i for i, (nal, _, _) in enumerate(au) if nal_type(nal) == kind)


# Access units with the PPS of the first one sent again at the start of each later one
def pps_each(aus):
    pps = aus[0][first(aus[0], 34)]
    return [aus[0]] + [[pps] + list(au) for au in aus[1:]]


def ts_tools(encode, out):
    bases = {name: rext_encode(encode, out, name) for name, _ in REXT_FORMATS}
    main = encode(out, *BASE)
    names = [name for name, _ in REXT_FORMATS]
    cases = []
    add = cases.append

    # Each SPS tool alone, in 4:2:2 and 4:4:4 at every bit depth
    for k, i in enumerate(TS_SPS):
        add(ts_case(bases[names[k]], [(ts_flags([i]), 0, None)] * 2))

    # Each transform skip size, with the SPS range extension absent, all off or carrying some tools
    for size, flags in ((0, None), (1, ts_flags([])), (2, ts_flags([1, 3])), (3, ts_flags([0, 2, 5]))):
        add(ts_case(bases[names[size + 1]], [(flags, 1, size)] * 2))

    # Every tool together, in 4:2:0, 4:2:2 and 4:4:4
    for aus in (main, bases['422_10'], bases['444_12']):
        add(ts_case(aus, [(ts_flags(TS_SPS), 1, 3)] * 3))

    # A PPS range extension without transform skip, and transform skip without a PPS range extension, so the size is
    # not coded and is zero
    add(ts_case(bases['444_8'], [(ts_flags(TS_SPS), 0, 0)] * 2))
    add(ts_case(bases['422_8'], [(ts_flags(TS_SPS), 1, None)] * 2))

    # Parameter sets redefined at each IDR access unit, the last one without any range extension
    add(ts_case(bases['444_10'][:1] * 3, [(ts_flags(TS_SPS), 1, 3), (ts_flags([0, 3]), 1, 1), (None, 1, None)]))

    # The PPS alone redefined from one picture to the next
    add(ts_case(pps_each(bases['422_12']), [(ts_flags([1, 2]), 1, 3), (None, 1, 1), (None, 0, 0)]))

    return cases


# The PPS of the next picture sent after the last slice segment of the earlier one, in the same job, redefining the
# transform skip size and then dropping the range extension
def ts_resend(encode, out):
    cases = []
    for later in ((ts_flags(TS_SPS), 1, 0), (ts_flags(TS_SPS), 0, None)):
        aus, values = ts_case(pps_each(rext_encode(encode, out, '422_10')), [(ts_flags(TS_SPS), 1, 2), later])
        cases.append(([aus[0] + aus[1][:1], aus[1][1:]], values))
    return cases


# The same PPS sent between the two slice segments of the earlier picture
def ts_midpic(encode, out):
    settings = [(ts_flags(TS_SPS), 1, 2), (ts_flags(TS_SPS), 1, 0)]
    aus, values = ts_case(pps_each(rext_encode(encode, out, '422_10')), settings)
    slices = [j for j, e in enumerate(aus[0]) if nal_type(e[0]) < 32]
    return [([aus[0][:slices[1]] + aus[1][:1] + aus[0][slices[1]:], aus[1][1:]], values)]


# Persistent Rice adaptation alone in every format, with the transform-skip tools, and turned on and off from one
# IDR access unit to the next
def rice(encode, out):
    bases = {name: rext_encode(encode, out, name) for name, _ in REXT_FORMATS}
    main = encode(out, *BASE)
    cases = []
    add = cases.append
    for aus in [main] + [bases[name] for name, _ in REXT_FORMATS]:
        add(ts_case(aus, [(ts_flags([RICE]), 0, None)] * 2))

    # Beside each transform-skip tool, and beside all of them in 4:2:0 and 4:4:4
    names = [name for name, _ in REXT_FORMATS]
    for k, i in enumerate(TS_SPS):
        add(ts_case(bases[names[k]], [(ts_flags([i, RICE]), 1, k % 4)] * 2))
    add(ts_case(main, [(ts_flags(TS_SPS + [RICE]), 1, 3)] * 3))
    add(ts_case(bases['444_12'], [(ts_flags(TS_SPS + [RICE]), 1, 1)] * 2))

    # Redefined at each IDR access unit: on, off with the other tools on, without a range extension, on again
    add(ts_case(bases['422_8'][:1] * 4, [(ts_flags([RICE]), 0, None), (ts_flags(TS_SPS), 1, 2), (None, 1, None),
                                          (ts_flags(TS_SPS + [RICE]), 1, 3)]))
    return cases


# The parameter sets of the next IDR picture, whose SPS turns persistent Rice adaptation on or off, sent after the
# last slice segment of the earlier picture in the same job
def rice_resend(encode, out):
    idr = rext_encode(encode, out, '422_10')[:1] * 2
    cases = []
    for earlier, later in ((ts_flags(TS_SPS), ts_flags([RICE])), (ts_flags([RICE]), ts_flags(TS_SPS)),
                           (None, ts_flags(TS_SPS + [RICE]))):
        aus, values = ts_case(idr, [(earlier, 1, 2), (later, 1, 0)])
        head = [e for e in aus[1] if nal_type(e[0]) >= 32]
        cases.append(([aus[0] + head, [e for e in aus[1] if nal_type(e[0]) < 32]], values))
    return cases


# Bypass alignment alone in every format and at 8, 10 and 12 bits, beside persistent Rice adaptation and the
# transform-skip tools, and turned on and off from one IDR access unit to the next
def align(encode, out):
    formats = REXT_FORMATS + DEEP_FORMATS
    bases = {name: rext_encode(encode, out, name) for name, _ in formats}
    main = encode(out, *BASE)
    cases = []
    add = cases.append
    for aus in [main] + [bases[name] for name, _ in formats]:
        add(ts_case(aus, [(ts_flags([BYPASS_ALIGN]), 0, None)] * 2))

    # Beside persistent Rice adaptation, beside each transform-skip tool, and beside all of them
    names = [name for name, _ in formats]
    for k, name in enumerate(('420_10', '422_8', '444_12')):
        add(ts_case(bases[name], [(ts_flags([RICE, BYPASS_ALIGN]), k % 2, k if k % 2 else None)] * 2))
    for k, i in enumerate(TS_SPS):
        add(ts_case(bases[names[k + 1]], [(ts_flags([i, BYPASS_ALIGN]), 1, (k + 1) % 4)] * 2))
    add(ts_case(main, [(ts_flags(TS_SPS + [RICE, BYPASS_ALIGN]), 1, 3)] * 3))
    add(ts_case(bases['420_12'], [(ts_flags(TS_SPS + [BYPASS_ALIGN]), 1, 2)] * 2))
    add(ts_case(bases['422_12'], [(ts_flags(TS_SPS + [RICE, BYPASS_ALIGN]), 1, 1)] * 2))

    # Redefined at each IDR access unit: on, off with the other tools on, without a range extension, on with every
    # tool, and off with persistent Rice adaptation alone
    add(ts_case(bases['444_8'][:1] * 5, [(ts_flags([BYPASS_ALIGN]), 0, None), (ts_flags(TS_SPS + [RICE]), 1, 2),
                                          (None, 1, None), (ts_flags(TS_SPS + [RICE, BYPASS_ALIGN]), 1, 3),
                                          (ts_flags([RICE]), 0, None)]))
    return cases


# The parameter sets of the next IDR picture, whose SPS turns bypass alignment on or off or drops the range extension,
# sent after the last slice segment of the earlier picture in the same job
def align_resend(encode, out):
    cases = []
    for name, earlier, later in (('422_10', ts_flags(TS_SPS + [RICE]), ts_flags(TS_SPS + [RICE, BYPASS_ALIGN])),
                                 ('422_10', ts_flags([BYPASS_ALIGN]), ts_flags(TS_SPS)),
                                 ('444_12', None, ts_flags([BYPASS_ALIGN])),
                                 ('420_10', ts_flags([RICE, BYPASS_ALIGN]), None)):
        aus, values = ts_case(rext_encode(encode, out, name)[:1] * 2, [(earlier, 1, 2), (later, 1, 0)])
        head = [e for e in aus[1] if nal_type(e[0]) >= 32]
        cases.append(([aus[0] + head, [e for e in aus[1] if nal_type(e[0]) < 32]], values))
    return cases


# Parameter-set slots kept across jobs, each access unit a job with the header error (0 when dispatched) and the
# segments that H.265 marks bad, taken from the specification
# The IDR access unit of the base stream with other parameter-set ids and PPS fields
def slot_variant(idr, sps=None, pps=None, pps_sps=None, slice_pps=None, pps_text='', cut=None):
    def sps_fn(n, *_):
        if sps is not None:
            n.set('sps_seq_parameter_set_id=e%d' % sps)

    def pps_fn(n, *_):
        n.set(pps_text)
        if pps is not None:
            n.set('pps_pic_parameter_set_id=e%d' % pps)
        if pps_sps is not None:
            n.set('pps_seq_parameter_set_id=e%d' % pps_sps)
        n.cut = cut

    def slice_fn(n, *_):
        if slice_pps is not None:
            n.set('slice_pic_parameter_set_id=e%d' % slice_pps)
    return edit(idr, (33, sps_fn), (34, pps_fn), ('slice', slice_fn))[0]


def slot_units(au, *kinds):
    return [e for e in au if nal_type(e[0]) in kinds]


def slots(encode, out):
    idr = encode(out, *BASE)[:1]

    def variant(**fields):
        return slot_variant(idr, **fields)

    units = slot_units
    full = variant(pps=5, slice_pps=5)
    pictures = {k: [e for e in variant(slice_pps=k) if nal_type(e[0]) < 32] for k in (5, 7, 9, 11, 12)}
    jobs = [
        # SPS 0 and PPS 5 in use, then SPS 3 alone and PPS 9 alone ahead of pictures that use them
        (full, 0),
        (units(variant(sps=3), 33) + pictures[5], 0),
        (full, 0),
        (units(variant(pps=9), 34) + pictures[5], 0),
        (units(variant(sps=3), 33) + units(variant(pps=9, pps_sps=3), 34) + pictures[5], 0),
        (pictures[9], 0),
        # A PPS 9 that fails its checks, and the slot left invalid
        (units(variant(pps=9, pps_text='pps_cb_qp_offset=s13'), 34) + pictures[5], 0),
        (pictures[9], 0x11),
        # Ids out of range change no slot
        (units(variant(pps=64), 34) + pictures[5], 0),
        (units(variant(sps=16), 33) + pictures[5], 0),
        # A PPS cut after its id fails the job and leaves its slot invalid
        (units(variant(pps=7, cut='init_qp_minus26'), 34) + pictures[5], 0x18),
        (pictures[7], 0x11),
        (pictures[5], 0),
        # Slots never written
        (pictures[12], 0x13),
        (units(variant(pps=11, pps_sps=6), 34) + pictures[11], 0x12),
    ]
    return [([au], [(error, set())]) for au, error in jobs]


# A picture that names a PPS which failed its checks and which names an SPS slot never written. The
# interface specification gives HDR_PARAM, as for any picture that refers to a failed parameter set.
def slots_order(encode, out):
    idr = encode(out, *BASE)[:1]
    full = slot_variant(idr, pps=5, slice_pps=5)
    failed = slot_units(slot_variant(idr, pps=9, pps_sps=3, pps_text='pps_cb_qp_offset=s13'), 34)
    picture = [e for e in slot_variant(idr, slice_pps=9) if nal_type(e[0]) < 32]
    jobs = [(full, 0), (failed + picture, 0x11)]
    return [([au], [(error, set())]) for au, error in jobs]


# P slices whose NumPicTotalCurr is 0, and slice chroma QP offsets that pass alone but not added to the PPS offsets
def slice_checks(encode, out):
    cases = []
    three = encode(out, 'craft_three', 'testsrc2=size=320x256:rate=25', 3, 'ctu=32:slices=3:bframes=0:ref=1')

    # Segments of each P picture: (short-term pictures as (delta, used), long-term items, long-term pictures used)
    def curr_case(lt, plan):
        def sps(n, *_):
            if n.value('log2_max_pic_order_cnt_lsb_minus4') != 4:
                raise ValueError('the long-term items below need 8-bit POC LSBs')
            sps_sets(n, [st_rps_bits([(1, 1)], [])], lt)

        def slice_fn(n, a, k):
            if not n.has('short_term_ref_pic_set_sps_flag'):
                return
            st, items, _ = plan.get((a, k), (None, '', 0))
            rps = 'short_term_ref_pic_set_sps_flag=1' if st is None else (
                F('short_term_ref_pic_set_sps_flag=0 inter_ref_pic_set_prediction_flag=0') + st_rps_bits(st, []))
            if lt is not None:
                items = items or ('num_long_term_sps=e0 num_long_term_pics=e0' if lt else 'num_long_term_pics=e0')
            set_rps(n, F(rps) + F(items))
        aus = edit(three, (33, sps), ('slice', slice_fn))
        bad = [set() for _ in aus]
        for (a, k), (st, _, lt_used) in plan.items():
            if (st is not None and not any(u for _, u in st)) and lt_used == 0:
                bad[a].add(k)
        cases.append((aus, [(0, b) for b in bad]))

    # A short-term picture not used by the current picture and no long-term picture, in the second of three segments
    curr_case(None, {(1, 1): ([(1, 0)], '', 0)})

    # Long-term pictures from the SPS list and from the header, used or not
    lsb = "poc_lsb_lt=8'%d used_by_curr_pic_lt_flag=%d delta_poc_msb_present_flag=0"
    curr_case([(3, 1), (9, 0)], {
        (1, 0): ([(1, 0)], "num_long_term_sps=e1 num_long_term_pics=e0 lt_idx_sps=1'1 delta_poc_msb_present_flag=0", 0),
        (1, 1): ([(1, 0)], "num_long_term_sps=e1 num_long_term_pics=e0 lt_idx_sps=1'0 delta_poc_msb_present_flag=0", 1),
        (1, 2): ([(1, 0)], 'num_long_term_sps=e0 num_long_term_pics=e1 ' + lsb % (5, 1), 1),
        (2, 0): ([(1, 0)], 'num_long_term_sps=e0 num_long_term_pics=e1 ' + lsb % (5, 0), 0),
        (2, 2): ([(1, 1)], 'num_long_term_sps=e0 num_long_term_pics=e1 ' + lsb % (6, 0), 0)})

    # Chroma QP offsets: the PPS offsets and each segment's offsets, at the edges of the sums, then the access unit
    # unchanged with its own PPS
    base = encode(out, *BASE)
    for pps, segments in (((-5, 0), ((-12, 0), (-7, 0))), ((0, -5), ((0, -12), (0, -7))),
                          ((5, 7), ((8, 5), (7, 5))), ((12, -12), ((-12, 12), (1, 0))),
                          ((-12, 12), ((0, 1), (12, -12))), ((3, -3), ((-12, 12), (12, -12))),
                          ((-1, 1), ((-12, -11), (12, 11)))):
        def chroma_slice(n, a, k, segments=segments):
            n.after('slice_qp_delta', 'slice_cb_qp_offset=s%d slice_cr_qp_offset=s%d' % segments[k])
        aus = edit(base[:1], (34, lambda n, *_, pps=pps: n.set(
            'pps_cb_qp_offset=s%d pps_cr_qp_offset=s%d pps_slice_chroma_qp_offsets_present_flag=1' % pps)),
            ('slice', chroma_slice)) + base[:1]
        bad = {k for k, offsets in enumerate(segments) if any(
            not (-12 <= v <= 12 and -12 <= p + v <= 12) for p, v in zip(pps, offsets))}
        cases.append((aus, [(0, bad), (0, set())]))
    return cases


# Later slice segments that name a PPS id other than the picture's: a slot never written, ids above 63, a PPS 5 of
# the same content earlier in the access unit, and a picture on PPS 63 with a later segment naming 64. Each of these
# segments fails before slice_segment_address, so its bad record carries an all-ones address.
def later_pps(encode, out):
    two = encode(out, *BASE)[:1]
    five = encode(out, 'craft_five', 'testsrc2=size=320x256:rate=25', 1, 'ctu=32:slices=5:bframes=0')[:1]
    if sum(nal_type(nal) < 32 for nal, _, _ in five[0]) != 5:
        raise SystemExit('craft: craft_five does not hold five slice segments')

    def names(aus, ids, pps=None):
        def slice_fn(n, a, k):
            if k in ids:
                n.set('slice_pic_parameter_set_id=e%d' % ids[k])

        def pps_fn(n, *_):
            n.set('pps_pic_parameter_set_id=e%d' % pps)
        passes = [('slice', slice_fn)] + ([(34, pps_fn)] if pps is not None else [])
        return edit(aus, *passes)[0]

    # Copy the access unit's PPS under another id, just after it
    def with_copy(aus, ids, copy):
        group = names(aus, ids)
        at = first(group, 34)
        nal, unit, _ = aus[0][first(aus[0], 34)]
        extra = Nal(nal, unit)
        extra.set('pps_pic_parameter_set_id=e%d' % copy)
        return group[:at + 1] + [(extra.bytes(), None, None)] + group[at + 1:]

    jobs = [
        # Slot 5 never written
        (names(two, {1: 5}), {1}),
        (names(five, {2: 5, 4: 5}), {2, 4}),
        # Ids above 63
        (names(five, {1: 64, 3: 1000}), {1, 3}),
        # A PPS 5 of the same content earlier in the access unit
        (with_copy(two, {1: 5}, 5), {1}),
        (with_copy(five, {1: 5, 2: 5, 3: 5, 4: 5}, 5), {1, 2, 3, 4}),
        # A picture on PPS 63, whose later segment names 64
        (names(five, {0: 63, 1: 64, 2: 63, 3: 63, 4: 63}, pps=63), {1}),
        # The access unit unchanged
        (list(five[0]), set()),
    ]
    return [([au], [(0, bad, bad)]) for au, bad in jobs]


# Intra IDR pictures of 80x48 luma samples in 16x16 CTBs from the model's encoder, in the slice segments that
# --segments lists at their addresses, d marking a dependent one
DEPENDENT = '--seed 71 --width 80 --height 48 --ctb 16 --dep-slices'


# An independent slice segment marked bad after its header was checked, because its NAL unit ends at the header's
# byte_alignment() or its last substream starts past the NAL end, then the same for an illegal header value and for
# entry points that sum to 2^32. The dependent segments up to the next independent one are marked bad too. Each
# access unit is followed by the same one unchanged.
def dependent_checks(encode_model, out):
    def empty(n):
        if not n.rest:
            raise SystemExit('craft: the segment to empty has no slice data')
        n.rest = ''

    def entries(n, offsets):
        replace_entries(n, 'num_entry_point_offsets=e%d offset_len_minus1=e31' % len(offsets) +
                        ''.join(" entry_point_offset_minus1=32'%d" % v for v in offsets))

    def last_past(n):
        offsets = [f[1] for f in n.f if f[0].startswith('entry_point_offset_minus1')]
        if not offsets:
            raise SystemExit('craft: the segment to change has no entry points')
        entries(n, offsets[:-1] + [0x7FFFFFFF])

    def wrap(n):
        entries(n, [0x7FFFFFFF, 0x7FFFFFFF])

    def illegal(n):
        n.set('slice_qp_delta=s60')

    plans = [
        # No slice data, two to five segments
        ('', '0,3,11d', 1, empty),
        ('', '0,7d', 0, empty),
        ('', '0,3d,11', 0, empty),
        ('', '0,4,8d,12', 1, empty),
        ('', '0,4,8,12d', 2, empty),
        ('', '0,3,6,9d,12', 2, empty),
        ('', '0,3,6d,9,12d', 3, empty),
        ('', '0,3d,6d,9,12d', 0, empty),

        # The last entry_point_offset_minus1 at 0x7FFFFFFF in 32 bits
        ('--wpp', '0,3,11d', 1, last_past),
        ('--wpp', '0,8d,12', 0, last_past),
        ('--wpp', '0,2,8d,10,13d', 1, last_past),

        # An illegal slice_qp_delta and entry points that sum to 2^32, marked bad by the header checks
        ('', '0,3,11d', 1, illegal),
        ('--wpp', '0,3,11d', 1, wrap),
    ]
    streams = {}
    cases = []
    for options, layout, damaged, change in plans:
        key = (options, layout)
        if key not in streams:
            name = 'dependent_%s%s' % ('wpp_' if options else '', layout.replace(',', '_'))
            streams[key] = encode_model(out, name, ' '.join([DEPENDENT, options, '--segments', layout]))[:1]
        segments = layout.split(',')

        # Stop unless the encoder wrote the segments at the listed addresses
        coded = []
        for nal, unit, _ in streams[key][0]:
            if nal_type(nal) < 32:
                values = {f[0]: f[1] for f in unit}
                coded.append('%d%s' % (values.get('slice_segment_address', 0),
                                       'd' if values.get('dependent_slice_segment_flag') else ''))
        if coded != segments:
            raise SystemExit('craft: the model encoded the slice segments %s, not %s' % (','.join(coded), layout))

        # The damaged segment and the dependent ones after it
        bad = {damaged}
        while max(bad) + 1 < len(segments) and segments[max(bad) + 1].endswith('d'):
            bad.add(max(bad) + 1)
        fields = {k: (int(segments[k].rstrip('d')), int(segments[k].endswith('d'))) for k in bad}
        aus = edit(streams[key], ('slice', lambda n, a, k, damaged=damaged, change=change:
                                  change(n) if k == damaged else None))
        if not cases:
            cases.append((streams[key], [(0, set())]))
        cases.append((aus + streams[key], [(0, bad, set(), fields), (0, set())]))
    return cases
