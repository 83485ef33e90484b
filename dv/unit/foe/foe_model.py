"""Clock-accurate, bit-exact model of dvk_foe, written from the unit's chapter."""
import math

ST_FO_COARSE = 5
FINE_STATES = (6, 7, 8, 9)
COS_Q = [round(1024 * math.cos(2 * math.pi * i / 1024)) for i in range(256)]
SIN_Q = [round(1024 * math.sin(2 * math.pi * i / 1024)) for i in range(256)]
ATAN = [round((1 << 18) * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(16)]
M20 = (1 << 20) - 1
M32 = (1 << 32) - 1


def signed(v, width):
    v &= (1 << width) - 1
    return v - (1 << width) if v >> (width - 1) else v


def rs(v, shift, width):
    v = (v + (1 << (shift - 1))) >> shift
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, v))


def derot_phasor(phase):
    a = (phase >> 10) & 1023
    q, i = a >> 8, a & 255
    c, s = COS_Q[i], SIN_Q[i]
    cos_v = [c, -s, -c, s][q]
    sin_v = [s, c, -s, -c][q]
    return cos_v, -sin_v


def fourth(i, q):
    x2r = rs(i * i - q * q, 6, 14)
    x2i = rs(2 * i * q, 6, 14)
    return rs(x2r * x2r - x2i * x2i, 8, 16), rs(2 * x2r * x2i, 8, 16)


def beat_sum(symbols, spc):
    total_re = total_im = 0
    for pol in range(2):
        z = [fourth(*symbols[pol * spc + k]) for k in range(spc)]
        for k in range(1, spc):
            cr, ci = z[k]
            pr, pi = z[k - 1]
            total_re += rs(cr * pr + ci * pi, 14, 14)
            total_im += rs(ci * pr - cr * pi, 14, 14)
    return total_re, total_im


def cordic(acc_re, acc_im):
    x, y = acc_re >> 2, acc_im >> 2
    if x < 0:
        z = -(1 << 17) if y < 0 else (1 << 17)
        x, y = -x, -y
    else:
        z = 0
    for i in range(16):
        sx, sy = x >> i, y >> i
        if y >= 0:
            x, y, z = x + sy, y - sx, z + ATAN[i]
        else:
            x, y, z = x - sy, y + sx, z - ATAN[i]
    return signed(z, 20)


class Foe:
    def __init__(self, spc):
        self.spc = spc
        self.log_p = int(math.log2(spc))
        self.grad = min(spc, 16)
        self.take_lat = 9 + int(math.log2(2 * spc))
        self.rst_q = 0
        self.reset()

    def reset(self):
        p = self.spc
        self.freq = 0
        self.ofs = 0
        self.nco_phase = self.nco_freq = self.nco_ofs = self.ramp_base = 0
        self.step = [0] * p
        self.phase = [0] * p
        self.phasor = [(1024, 0)] * p
        self.pending_out = []
        self.state = "IDLE"
        self.len = self.take_cnt = self.got_cnt = 0
        self.acc_re = self.acc_im = 0
        self.cstep = 0
        self.z_final = 0
        self.takes = []

    def clock(self, c, rst, restart, seq, cfg_len, valid, suspect, beat, symbols, res_valid,
              res, fcorr, sign):
        """Outputs visible in clock c, then the register update at its end."""
        outputs = None
        for item in self.pending_out:
            if item[0] == c:
                outputs = item
        fo_est = signed(self.freq >> 12, 20)
        fo_done = int(self.state == "DONE")
        init = (not self.rst_q) or restart
        self.rst_q = 0 if rst else 1
        if init:
            self.reset()
            return outputs, fo_est, fo_done

        # derotation of this clock's beat
        if valid:
            data = []
            for pol in range(2):
                for k in range(self.spc):
                    i, q = symbols[pol * self.spc + k]
                    pc, ps = self.phasor[k]
                    data.append((rs(i * pc - q * ps, 10, 10), rs(i * ps + q * pc, 10, 10)))
            self.pending_out.append((c + 3, beat, suspect, data, list(self.phasor[: self.grad])))
        self.pending_out = [o for o in self.pending_out if o[0] > c]

        # coarse state machine
        in_coarse = seq == ST_FO_COARSE
        take_in = self.state == "ACC" and valid and not suspect and self.take_cnt < self.len
        arrived = [t for t in self.takes if t[0] == c]
        take_out = self.state == "ACC" and bool(arrived)
        last_sum = take_out and self.got_cnt == self.len - 1
        angle_end = self.state == "ANGLE" and self.cstep == 33
        load = angle_end and in_coarse
        if not in_coarse:
            nxt = "IDLE"
        elif self.state == "IDLE":
            nxt = "ACC"
        elif self.state == "ACC" and last_sum:
            nxt = "ANGLE"
        elif self.state == "ANGLE" and angle_end:
            nxt = "DONE"
        else:
            nxt = self.state
        if self.state == "IDLE":
            self.len = 1 << min(cfg_len, 10)
            self.take_cnt = self.got_cnt = 0
            self.acc_re = self.acc_im = 0
        elif self.state == "ACC":
            if take_in:
                self.take_cnt += 1
                self.takes.append((c + self.take_lat,) + beat_sum(symbols, self.spc))
            if take_out:
                self.got_cnt += 1
                self.acc_re += arrived[0][1]
                self.acc_im += arrived[0][2]
        if self.state == "ANGLE" and self.cstep == 0:
            self.z_final = cordic(self.acc_re, self.acc_im)
        self.cstep = self.cstep + 1 if self.state == "ANGLE" else 0
        if self.state != "ACC":
            self.takes = []
        else:
            self.takes = [t for t in self.takes if t[0] > c]
        self.state = nxt

        # loop registers
        freq_before = self.freq
        ofs_before = self.ofs
        if load:
            self.freq = (self.z_final & M20) << 12
        elif fcorr:
            self.freq = (self.freq + (-(1 << 30) if sign else (1 << 30))) & M32
        elif res_valid and seq in FINE_STATES:
            e = signed(res, 16)
            self.freq = (self.freq + ((e * 4) >> self.log_p)) & M32
            self.ofs = (self.ofs + (e >> 2)) & M20

        # ramp
        if valid:
            p = self.spc
            new_phasor = [derot_phasor(ph) for ph in self.phase]
            new_phase = [(self.ramp_base + s) & M20 for s in self.step]
            new_step = [(k * self.nco_freq) & M20 for k in range(p)]
            new_base = (self.nco_phase + self.nco_ofs) & M20
            self.nco_phase = (self.nco_phase + p * self.nco_freq) & M20
            self.nco_freq = (freq_before >> 12) & M20
            self.nco_ofs = ofs_before
            self.ramp_base = new_base
            self.step, self.phase, self.phasor = new_step, new_phase, new_phasor
        return outputs, fo_est, fo_done
