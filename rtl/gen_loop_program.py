#!/usr/bin/env python3
"""Writes rtl/tic_loop_program_rom.sv, the loop engine's program table.

Run from the repository root: python3 rtl/gen_loop_program.py
"""

import sys

FIELDS = dict(alu='AluNone', src='SrcZero', neg='NegNone', cin='CinNone', cond='CondAlways',
              dst='DstNone', test='TestNone', act='ActNone', ram=0, ram_next=0, coef=0,
              shadow=0, write=0, mul=0, mul_src='MulAcc', mul_b=0, dither=0, next='NextStep',
              target=None, imm=0)

PROGRAM = []
LABELS = {}
NOTES = {}


def label(name):
    LABELS[name] = len(PROGRAM)


def note(text):
    NOTES[len(PROGRAM)] = text


def op(alu=None, src=None, **kw):
    ins = dict(FIELDS)
    if alu:
        ins['alu'] = 'Alu' + alu
    if src is not None:
        if isinstance(src, int):
            ins['src'] = 'SrcImm'
            ins['imm'] = src
        else:
            ins['src'] = 'Src' + src
    for key, value in kw.items():
        if key not in FIELDS:
            raise KeyError(key)
        if key in ('neg', 'cin', 'cond', 'dst', 'test', 'act', 'next', 'mul_src') and value:
            prefix = dict(neg='Neg', cin='Cin', cond='Cond', dst='Dst', test='Test', act='Act',
                          next='Next', mul_src='Mul')[key]
            value = prefix + value
        ins[key] = value
    if ins['ram_next']:
        ins['ram'] = 1
    PROGRAM.append(ins)


def clamp_to_range():
    """acc = sat(acc, lo, hi) of the loop in work"""
    op('Less', 'RangeLow')
    op('Load', 'RangeLow', cond='Flag')
    op('More', 'RangeHigh')
    op('Load', 'RangeHigh', cond='Flag')


# Class pass and sums, from u0
note('class shifts: OR of the magnitudes, by leading ones')
label('class')
op(ram=1)
op(act='ClassP')
op(act='ClassM', next='Lane', target='class')

note('SP, SR and SM')
op('Load', 'Zero')
label('sum_p')
op(ram=1)
op('Add', 'MantP', next='Lane', target='sum_p')
op(dst='PowerSum')
op('Load', 'Zero')
label('sum_r')
op(ram=1)
op('Add', 'MantR', next='Lane', target='sum_r')
op(dst='PairSum')
op('Load', 'Zero')
label('sum_m')
op('Add', 'MantM', next='Lane', target='sum_m')
op(dst='LaneSum')

# Update tests. POWER_FLOOR is loaded straight from the register in the
# slot's first cycle, which the sums phase always reaches in time, so the
# engine holds no copy of it. A wait moves on in cycle imm + 1, so the load
# follows a wait for SlotTests - 2.
note('update tests')
note('low power: SP < sh(POWER_FLOOR, e - W - 4)')
op('Load', 'ClassP')
op('Sub', 'LogWindows')
op('Sub', 4, dst='Tmp')
op(next='Wait', imm='SlotTests - 2')
op('Load', 'Floor')
op('Shift', 'Tmp')
op('Sat')
op('More', 'PowerSum', test='Power')

note('clipping: CL > (2^W >> CLIP_SHIFT)')
op('Load', 'ClipLimit')
op('Less', 'Clip', test='Clip')

note('offset test: mo in b, cm in a, 20 cm in d, kc - 1 - f in tmp')
op('Load', 'Zero')
label('offset_sum')
op(coef=1)
op('Add', 'Coef', next='Lane', target='offset_sum')
op('Shift', 4, dst='RegB')
op('Load', 'Count')
op('Load', 'Lead')
op('Sub', 7, dst='Tmp')
op('Load', 'Count')
op('Shift', 'Tmp', dst='RegA')
op(mul=1, mul_src='Imm', imm=20)
op()
op('Load', 'Product', dst='RegD')
op('Load', 'Tmp')
op('Add', 6)
op('Sub', 'ClassM', dst='Tmp')
label('offset_lane')
op(coef=1)
op('Load', 'Coef')
op('Sub', 'RegB')
op(mul=1)
op()
op('Load', 'Product')
op('Shift', 7, dst='RegE')
op('Load', 'MantM16')
op('Sub', 'LaneSum')
op('Shift', 'Tmp')
op('Add', 'RegE')
op('Load', 'Acc', neg='IfNegative')
op('More', 'RegD', test='Offset', next='Lane', target='offset_lane')

note('concentration test: h in e, bq then V in f')
op('Load', 'ConcSquare')
op('Load', 'Bits')
op('Sub', 18)
op('Less', 'Zero')
op('Load', 'Zero', cond='Flag')
op('Add', 1)
op('Shift', 1)
op('Shift', -1, dst='RegE')
op('Load', 'ConcSquare')
op('Shift', 'RegE', dst='RegF')
op('Load', 'RegE')
op('Shift', 1, dst='Tmp')
op('Load', 'ConcSum')
op('Shift', 'Tmp', dst='RegA')
op(mul=1)
op('Load', 'RegF')
op('Sub', 'Product', dst='RegF')
op('Load', 'LogWindows')
op('Add', 'ConcShift')
op('Add', 'RegE')
op('Add', 2)
op('Sub', 'ClassConc', dst='Tmp')
note('X = (P[0] + P[1] - 2 R[0]) >>> max(0, e - 3)')
op(ram=1)
op('Load', 'ConcP', ram=1)
op('Sub', 'ConcR', ram=1)
op('Sub', 'ConcR', ram_next=1)
op('Add', 'ConcP')
op('Shift', 'Tmp')
op('Less', 'RegF', cond='ConcComplete', test='Conc')

note('spread: |Dp[l]| or |Dr[l]| > SP >> SPREAD_SHIFT')
op('Load', 'PowerSum')
op('Shift', 'SpreadShift', dst='RegD')
label('spread_lane')
op(ram=1)
op('Load', 'MantP16')
op('Sub', 'PowerSum')
op('Load', 'Acc', neg='IfNegative')
op('More', 'RegD', test='Spread', ram=1)
op('Load', 'MantR16')
op('Sub', 'PairSum')
op('Load', 'Acc', neg='IfNegative')
op('More', 'RegD', test='Spread', next='Lane', target='spread_lane')

note('near fs/2 and near DC')
op('Load', 'PowerSum')
op('Add', 'PairSum')
op('Shift', 'NyquistShift', neg='Always')
op('Less', 'PowerSum', test='Nyquist')
op('Load', 'PowerSum')
op('Sub', 'PairSum')
op('Shift', 'DcShift', neg='Always')
op('Less', 'PowerSum', test='Dc')
op(act='Decide')


def loop_section(name, title, slot, index, after, step_pass):
    """One loop: wait for its slot, then the step pass and the zero-sum fill
    when it learns, or the copy of its active values when it is frozen"""
    note(title)
    label(name)
    op(next='Wait', imm=slot)
    op(act='SetLoop', imm=index)
    op(cond='Frozen', next='Branch', target=f'{name}_frozen')
    step_pass()
    op(next='Call', target='fill')
    op(next='Jump', target=after)
    label(f'{name}_frozen')
    op(next='Call', target='frozen')


# Offset loop: n = sh(Dm, lead(C) - 1 - f)
def offset_pass():
    op('Load', 'Count')
    op('Load', 'Lead')
    op('Sub', 1)
    op('Sub', 'ClassM', dst='RegD')
    label('offset_step')
    op('Load', 'MantM16')
    op('Sub', 'LaneSum')
    op('Shift', 'RegD', next='Call', target='step')
    op(next='Lane', target='offset_step')


# Gain loop: n = sh(SP - 16 p, lead(SP) - 15)
def gain_pass():
    op('Load', 'PowerSum')
    op('Load', 'Lead')
    op('Sub', 15, dst='RegD')
    label('gain_step')
    op('Load', 'PowerSum', ram=1)
    op('Sub', 'MantP16')
    op('Shift', 'RegD', next='Call', target='step')
    op(next='Lane', target='gain_step')


# Skew loop: a in a, b in b, d in c, k then sq - 4 in d, p in e, pm in f
# (e and f in two words)
def skew_pass():
    note('k = max(0, bits(SP) - 13), a = SP >> k, b = sat(SR >>> k, -2^13, 2^13 - 1)')
    op('Load', 'PowerSum')
    op('Load', 'Bits')
    op('Sub', 13)
    op('Less', 'Zero')
    op('Load', 'Zero', cond='Flag')
    op(dst='RegD')
    op('Load', 'PowerSum')
    op('Shift', 'RegD', dst='RegA')
    op('Load', 'PairSum')
    op('Shift', 'RegD')
    op('Less', -8192)
    op('Load', -8192, cond='Flag')
    op('More', 8191)
    op('Load', 8191, cond='Flag')
    op(dst='RegB')

    note('deviation shift d from the leading ones of Dp and Dr')
    op('Load', 'Zero', dst='Tmp')
    label('skew_class')
    op(ram=1)
    op('Load', 'MantP16')
    op('Sub', 'PowerSum')
    op('Load', 'Bits')
    op('More', 'Tmp')
    op(cond='Flag', dst='Tmp', ram=1)
    op('Load', 'MantR16')
    op('Sub', 'PairSum')
    op('Load', 'Bits')
    op('More', 'Tmp')
    op(cond='Flag', dst='Tmp', next='Lane', target='skew_class')
    op('Load', 'Tmp')
    op('Sub', 13)
    op('Less', 'Zero')
    op('Load', 'Zero', cond='Flag')
    op(dst='RegC')

    note('N = a ((max(0, a - b)) >> 1), sq - 4 = lead(N) + k - d - 19')
    op('Load', 'RegA')
    op('Sub', 'RegB')
    op('Less', 'Zero')
    op('Load', 'Zero', cond='Flag')
    op('Shift', 1)
    op(mul=1)
    op()
    op('Load', 'Product')
    op('Load', 'Lead')
    op('Add', 'RegD')
    op('Sub', 'RegC')
    op('Sub', 19, dst='RegD')

    note('first pass: pm')
    op('Load', 'Zero', dst='RegE')
    op('Load', 'Zero', dst='RegF')
    label('skew_mean')
    op(cond='LastLane', next='Branch', target='skew_mean_end')
    op(next='Call', target='pair')
    op('Load', 'RegE')
    op('Shift', 4)
    op('Add', 'RegF', dst='RegF', next='Lane', target='skew_mean')
    label('skew_mean_end')
    op(act='LaneZero')

    note('second pass: n = sat20(sat40(pm - p) >>> 4)')
    op('Load', 'Zero', dst='RegE')
    label('skew_step')
    op('Load', 'RegF')
    op('Sub', 'RegE')
    op('SatWide')
    op('Shift', 4)
    op('Sat', next='Call', target='step')
    op(cond='LastLane', next='Branch', target='skew_step_end')
    op(next='Call', target='pair')
    op(next='Lane', target='skew_step')
    label('skew_step_end')
    op(act='LaneZero')


loop_section('offset', 'offset loop', 'SlotOffset', 0, 'gain', offset_pass)
loop_section('gain', 'gain loop', 'SlotGain', 1, 'skew', gain_pass)
loop_section('skew', 'skew loop', 'SlotSkew', 2, 'monitor', skew_pass)

# Monitors of the loops that learned
note('monitors')
label('monitor')
op(next='Wait', imm='SlotMonitor')
op(act='SetLoop', imm=0)
label('monitor_loop')
op(cond='Frozen', next='Branch', target='monitor_next')
op('Load', 'Largest')
op('Less', 'ConvThreshold')
op('Load', 'ConvRun', cond='Flag')
op('Load', -1, cond='NotFlag')
op('Less', 255)
op('Add', 1, cond='Flag')
op(dst='ConvRun')
op('Less', 'ConvCount')
op(dst='ConvNext')
op('Load', 'Largest')
op('More', 'DivThreshold')
op('SetFlag', cond='Clamped')
op('Load', 'DivRun', cond='Flag')
op('Load', -1, cond='NotFlag')
op('Less', 255)
op('Add', 1, cond='Flag')
op(dst='DivRun')
op('Less', 'DivCount')
op(dst='DivNext')
label('monitor_next')
op(next='Loop', target='monitor_loop')
op(next='Commit')

# Step of one lane from n in acc: dither, shift, limit, leakage, range
note('step: st = sat((n + d) >>> SHIFT, -L, L) - (c >>> LEAK_SHIFT), v = sat(c + st, lo, hi)')
label('step')
op(dither=1)
op('Shift', 'LoopShift')
op('Add', 'Zero', cin='Dither')
op('More', 'Limit')
op('Load', 'Limit', cond='Flag')
op('Less', 'Limit', neg='Always')
op('Load', 'Limit', neg='Always', cond='Flag')
op(dst='Tmp', coef=1)
op('Load', 'Coef')
op('Shift', 'LeakShift')
op('Load', 'Zero', cond='NoLeak')
op('Load', 'Acc', neg='Always')
op('Add', 'Tmp', dst='Tmp')
op('Load', 'Acc', neg='IfNegative')
op('More', 'Largest')
op(cond='Flag', dst='Largest', coef=1)
op('Load', 'Coef')
op('Add', 'Tmp')
clamp_to_range()
op('Add', 'Total', write=1, dst='Total', next='Return')

# Zero-sum fill over the shadow copy: two spread passes, then the settle
# pass. Each spread pass divides |T| by the n free lanes, restoring and one
# quotient bit per lane step, with the remainder above the quotient in acc
# and D = (n << 16) - 1, so that acc > D is acc >= n << 16 and the subtract
# sets the quotient bit.
note('spread: q = |T| / n in b, rest in tmp')
label('fill')
op('Load', 'FreeCount')
op('ShiftWide', -16)
op('Sub', 1, dst='RegE')
op('Load', 'Total')
op('Load', 'Acc', neg='IfNegative')
label('fill_divide')
op('ShiftWide', -1)
op('More', 'RegE')
op('Sub', 'RegE', cond='Flag', next='Lane', target='fill_divide')
op(dst='RegE')
op('Shift', 16, dst='Tmp')
op('ShiftWide', -16)
op('Sub', 'RegE')
op('Load', 'Acc', neg='Always', dst='RegB')

note('v = sat(v - sign(T) (q + below), lo, hi)')
op(act='FillStart')
label('fill_lane')
op(coef=1, shadow=1)
op('Load', 'Coef')
op('Sub', 'RegB', neg='Fill', cin='Fill')
clamp_to_range()
op('Add', 'Total', dst='Total', write=1, next='Lane', target='fill_lane')
op(next='Pass', target='fill')

note('settle: v\' = sat(v - R, lo, hi), R = R + v\' - v')
op(act='FillStart')
op('Load', 'FillTotal', dst='Total')
label('settle_lane')
op(coef=1, shadow=1)
op('Load', 'Coef')
op('Sub', 'Total', dst='Tmp')
clamp_to_range()
op('Sub', 'Tmp', dst='Total', write=1, next='Lane', target='settle_lane')
op(act='FillEnd', next='Return')

# Frozen loop: its active values to the shadow copy
note('frozen loop: copy the active values')
label('frozen')
op(coef=1)
op('Load', 'Coef')
op(write=1, next='Lane', target='frozen')
op(next='Return')

# q[l] and p[l+1] = sat40(p[l] + sh40(q[l], sq - 4)) of the lane in lane
note('pair statistic: q = 2 a dr - b dp - b dp\'')
label('pair')
op(ram=1)
op('Load', 'MantP16', ram=1)
op('Sub', 'PowerSum')
op('Shift', 'RegC', dst='Tmp', ram=1)
op('Load', 'MantR16')
op('Sub', 'PairSum')
op('Shift', 'RegC', dst='LaneSum', ram_next=1)
op('Load', 'MantP16')
op('Sub', 'PowerSum')
op('Shift', 'RegC')
op(mul=1, mul_b=1)
op(mul=1, mul_src='LaneSum')
op('Load', 'Product', neg='Always', mul=1, mul_src='LaneSum')
op('Add', 'Product', mul=1, mul_src='Tmp', mul_b=1)
op('Add', 'Product')
op('Sub', 'Product')
op('ShiftWide', 'RegD')
op('Add', 'RegE')
op('SatWide', dst='RegE', next='Return')


def emit(out):
    order = list(FIELDS)
    out.write('// Loop engine program table, written by rtl/gen_loop_program.py; do not edit\n\n')
    out.write('module tic_loop_program_rom\n  import tic_pkg::*;\n(\n')
    out.write('    input logic [LoopPcWidth-1:0] pc,\n    output loop_instr_t instr\n);\n\n')
    out.write('  always_comb begin\n    instr = LoopNop;\n    case (pc)\n')
    for pc, ins in enumerate(PROGRAM):
        if pc in NOTES:
            out.write(f'      // {NOTES[pc]}\n')
        parts = []
        for key in order:
            value = ins[key]
            if value == FIELDS[key] and key != 'target':
                continue
            if key == 'target':
                if value is None:
                    continue
                value = f"{LABELS[value]}"
                parts.append(f"instr.target = LoopPcWidth'({value});")
                continue
            if key == 'imm':
                if isinstance(value, str):
                    parts.append(f"instr.imm = LoopImmWidth'({value});")
                else:
                    parts.append(f"instr.imm = LoopImmWidth'({value});" if value >= 0 else
                                 f"instr.imm = -LoopImmWidth'({-value});")
                continue
            if isinstance(value, int):
                parts.append(f"instr.{key} = 1'b{value};")
            else:
                parts.append(f"instr.{key} = {value};")
        body = '\n'.join('        ' + part for part in parts)
        out.write(f"      {pc}: begin\n{body}\n      end\n" if parts else f"      {pc}: ;\n")
    out.write('      default: ;\n    endcase\n  end\n\nendmodule\n')


def successors(pc):
    ins = PROGRAM[pc]
    kind = ins['next']
    target = LABELS.get(ins['target'])
    if kind in ('NextJump', 'NextCall'):
        return [target]
    if kind == 'NextReturn':
        return [at + 1 for at, other in enumerate(PROGRAM) if other['next'] == 'NextCall']
    if kind == 'NextCommit':
        return []
    if kind == 'NextWait':
        return [pc, pc + 1]
    return [pc + 1] if target is None else [pc + 1, target]


# The bank's read port is never asked for in two cycles in a row
def check_reads():
    for pc, ins in enumerate(PROGRAM):
        for at in successors(pc) if ins['coef'] else []:
            if PROGRAM[at]['coef']:
                sys.exit(f'bank read at {at} may directly follow the one at {pc}')


if __name__ == '__main__':
    if len(PROGRAM) > 512:
        sys.exit('program longer than the table')
    check_reads()
    with open('rtl/tic_loop_program_rom.sv', 'w') as handle:
        emit(handle)
    print(f'{len(PROGRAM)} instructions')
