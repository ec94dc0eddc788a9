# ============================================================================
# phantom.py : elliptical water phantoms and DAS counts
# ============================================================================
"""Analytic projections of elliptical water phantoms.

Geometry
--------
The scanner is modelled with third-generation fan-beam geometry. The source
turns on a circle of radius ``source_distance`` (570 mm) about the
isocentre. Channel ``c`` of ``nch`` sees the ray at fan angle
``gamma_c = asin(u_c / source_distance)``, with the channels spread evenly in
``u`` over the field of view ``fov`` (500 mm), so ``u_c = (c - (nch - 1) / 2)
* fov / nch``. At gantry angle ``theta`` that ray is the line
``x cos phi + y sin phi = t`` with ``phi = theta + gamma_c`` and
``t = source_distance * sin gamma_c = u_c``. A view half a rotation later
sees the same lines mirrored in the channel index, so the opposite view is
close to, but not the same as, the view it stands for. ``spacing="angle"``
spreads the channels evenly in fan angle instead, ``gamma_c = ((c + 0.5) /
nch - 0.5) * 2 asin(fov / 2 / source_distance)``, with ``t = source_distance *
sin gamma_c``. ``geometry="parallel"`` sets ``gamma_c = 0`` and gives parallel
rays at distance ``u_c``.

An ellipse of semi-axes ``a`` and ``b`` (mm), rotated by ``phi`` and centred at
``(x0, y0)``, of linear attenuation ``mu`` (1/mm), has the line integral::

    s^2  = a^2 cos^2(theta - phi) + b^2 sin^2(theta - phi)
    t0   = x0 cos theta + y0 sin theta
    p    = 2 mu a b sqrt(s^2 - (t - t0)^2) / s^2     where |t - t0| < s

Row groups sit along z at ``z_view + (r - (nrg - 1) / 2) * row_pitch``. The
phantom is an elliptical cylinder whose semi-axes can vary along z by a
sinusoidal taper, so helical scans see a changing cross-section and the
leading row group sees it first.

Counts
------
A ray of line integral ``p`` receives ``I0 exp(-p)`` quanta on average. The
DAS count is a Poisson draw of that mean from a generator with a fixed seed,
plus the channel offset, divided by the channel gain, clamped to the 24-bit
range. The reference detector sees ``I0`` with its own Poisson draw, or
``header_i0="mean"`` writes ``I0`` itself into every header.
"""

import numpy as np

WATER_MU = 0.019          # 1/mm
ANGLE_COUNTS = 1 << 20
SAMPLE_MAX = (1 << 24) - 1


class Ellipse:
    """Water ellipse, optionally tapered along z."""

    def __init__(self, a, b, x0=0.0, y0=0.0, phi=0.0, mu=WATER_MU,
                 taper=0.0, taper_period=400.0):
        self.a = float(a)
        self.b = float(b)
        self.x0 = float(x0)
        self.y0 = float(y0)
        self.phi = float(phi)
        self.mu = float(mu)
        self.taper = float(taper)
        self.taper_period = float(taper_period)

    def axes_at(self, z_mm):
        scale = 1.0 + self.taper * np.sin(2.0 * np.pi * z_mm / self.taper_period)
        return self.a * scale, self.b * scale

    def project(self, theta, t, z_mm=0.0):
        """Line integrals at angle theta (rad) for ray offsets t (mm)."""
        a, b = self.axes_at(z_mm)
        t = np.asarray(t, dtype=np.float64)
        d = theta - self.phi
        s2 = (a * np.cos(d)) ** 2 + (b * np.sin(d)) ** 2
        t0 = self.x0 * np.cos(theta) + self.y0 * np.sin(theta)
        r2 = s2 - (t - t0) ** 2
        return np.where(r2 > 0.0, 2.0 * self.mu * a * b * np.sqrt(np.clip(r2, 0.0, None)) / s2, 0.0)


class Scanner:
    """Acquisition geometry and view sequence."""

    def __init__(self, nch=16, nrg=1, nviews=1200, fov=500.0, row_pitch=5.0,
                 i0=1 << 22, angle_start=0, couch_start=0, couch_step=0,
                 seed=1, geometry="fan", source_distance=570.0, spacing="distance",
                 header_i0="draw"):
        if spacing not in ("distance", "angle") or header_i0 not in ("draw", "mean"):
            raise ValueError("unknown spacing %r or header I0 %r" % (spacing, header_i0))
        if spacing == "angle" and geometry != "fan":
            raise ValueError("spacing in fan angle needs the fan geometry")
        self.nch = nch
        self.nrg = nrg
        self.nviews = nviews
        self.fov = float(fov)
        self.row_pitch = float(row_pitch)
        self.i0 = int(i0)
        self.angle_start = int(angle_start)
        self.couch_start = int(couch_start)      # micrometres
        self.couch_step = int(couch_step)        # micrometres per view
        self.header_i0 = header_i0
        self.rng = np.random.default_rng(seed)
        self.pitch = self.fov / nch
        self.t = (np.arange(nch) - (nch - 1) / 2.0) * self.pitch
        if spacing == "angle":
            half = np.arcsin(self.fov / 2.0 / source_distance)
            self.gamma = ((np.arange(nch) + 0.5) / nch - 0.5) * 2.0 * half
            self.t = source_distance * np.sin(self.gamma)
        elif geometry == "fan":
            self.gamma = np.arcsin(self.t / source_distance)
        else:
            self.gamma = np.zeros(nch)

    def angle_of(self, view):
        """Binary gantry angle of a view, 2^20 counts per revolution."""
        return (self.angle_start + (view * ANGLE_COUNTS) // self.nviews) % ANGLE_COUNTS

    def couch_of(self, view):
        return self.couch_start + view * self.couch_step

    def line_integrals(self, phantom, view):
        """Noise-free line integrals, shape (nrg, nch)."""
        theta = 2.0 * np.pi * self.angle_of(view) / ANGLE_COUNTS
        z_mm = self.couch_of(view) / 1000.0
        rows = []
        for r in range(self.nrg):
            zr = z_mm + (r - (self.nrg - 1) / 2.0) * self.row_pitch
            rows.append(phantom.project(theta + self.gamma, self.t, zr))
        return np.array(rows)

    def counts(self, phantom, view, offset=None, gain=None):
        """Reference count and raw DAS samples (nrg, nch) with Poisson noise.

        ``offset`` and ``gain`` are per-sample arrays (counts and linear gain)
        that the ingest correction undoes. Defaults are 0 and 1."""
        p = self.line_integrals(phantom, view)
        quanta = self.rng.poisson(self.i0 * np.exp(-p)).astype(np.float64)
        if gain is not None:
            quanta = quanta / gain
        if offset is not None:
            quanta = quanta + offset
        raw = np.clip(np.rint(quanta), 0, SAMPLE_MAX).astype(np.int64)
        if self.header_i0 == "mean":
            i0 = int(np.clip(self.i0, 1, SAMPLE_MAX))
        else:
            i0 = int(np.clip(self.rng.poisson(self.i0), 1, SAMPLE_MAX))
        return i0, raw


def axis_ratio_phantom(ratio, major=170.0, off_centre=(0.0, 0.0), phi=0.0, taper=0.0):
    """Ellipse with the given axis ratio and semi-major axis in mm."""
    return Ellipse(major, major / ratio, off_centre[0], off_centre[1], phi, taper=taper)
