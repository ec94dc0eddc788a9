.. ===========================================================================
.. zref.rst : z reference unit, couch prediction and scout profile
.. ===========================================================================

10.5 Z reference
----------------

The z reference (``mbt_zrf``) predicts the couch position of the target view
k+d, maps it to an index of a 4,096-entry scout profile and interpolates the
profile between two adjacent entries. The result is the z reference factor
ZFAC in unsigned Q2.14, which modulation multiplies into the setpoint. The
unit also predicts the couch position of a bad view.

The unit takes the record from angle and is a fixed-latency pipeline without
backpressure. Every record that enters leaves exactly ``MBT_ZRF_LAT`` cycles
later. Couch positions are signed 32-bit micrometres, and every sum of
positions is taken modulo 2^32 and read as a signed number.

10.5.1 Ports
~~~~~~~~~~~~

The following table lists the ports of ``mbt_zrf`` beyond ``clk`` and
``rst_n``. Every output is driven from a register.

==========================  ====  =====  ==========================================
Port                        Dir   Width  Description
==========================  ====  =====  ==========================================
``mbt_reg_cfg_load``        in    1      load of the active configuration
``mbt_reg_cfg_lookahead``   in    9      lookahead d, 1 to 256, static
``mbt_reg_shd_z_origin``    in    32     couch position of entry 0, signed µm
``mbt_reg_shd_z_scale``     in    32     entries per µm, unsigned Q8.24
``mbt_reg_ztab_req``        in    1      table request, one-cycle pulse
``mbt_reg_ztab_we``         in    1      write when high
``mbt_reg_ztab_addr``       in    12     table entry
``mbt_reg_ztab_wdata``      in    16     entry to write, unsigned Q2.14
``mbt_zrf_ztab_rdata``      out   16     entry read
``mbt_ang_rec_valid``       in    1      input record, one-cycle pulse
``mbt_ang_rec``             in    296    input record
``mbt_zrf_rec_valid``       out   1      output record, one-cycle pulse
``mbt_zrf_rec``             out   296    output record
==========================  ====  =====  ==========================================

The build parameter ``ZREF_ON`` selects the unit. Section 10.5.7 describes
the build without it.

10.5.2 Configuration
~~~~~~~~~~~~~~~~~~~~

The unit keeps active copies ORG and SCL of ``mbt_reg_shd_z_origin`` and
``mbt_reg_shd_z_scale``. Both are loaded at ``mbt_reg_cfg_load`` and in the
input cycle of a record with ``FLAGS.COMMIT`` set, and that record is already
processed with the new copies. Reset clears them. The lookahead d is static
and used directly.

SCL is the number of table entries per micrometre with 24 fraction bits. A
profile of 4,096 entries over a scout of length L µm has SCL =
round(4095 · 2^24 / L).

10.5.3 Couch step and prediction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A view is good when ``FLAGS.PRED_ONLY`` is clear. The unit keeps the state
below. Reset and ``mbt_reg_cfg_load`` clear every register.

==========  =====  ===========================================================
Name        Width  Meaning
==========  =====  ===========================================================
Z_G         32     COUCH of the last good view, 0 before the first one
NBAD        32     accepted views since the last good view
LAST_GOOD   1      the previous accepted view since the load was good
DZ          32     couch step, signed µm per view
==========  =====  ===========================================================

For each record, in order of arrival:

1. A good view keeps its header COUCH. If LAST_GOOD = 1, DZ = COUCH − Z_G.
   Then Z_G = COUCH, NBAD = 0 and LAST_GOOD = 1.
2. A bad view gets COUCH = Z_G + n·DZ with n = NBAD + 1, and the product
   taken modulo 2^32. Then NBAD = n and LAST_GOOD = 0.
3. The predicted position is Z = COUCH + d·DZ, with the DZ after step 1.

DZ is the step between the last two good views only when they are
consecutive accepted views. A good view that follows a bad one keeps the
previous DZ, because the difference to the last good view spans more than one
view and would scale the step by the number of views between. After a load DZ
is 0 until two consecutive good views have been seen, so the prediction is
the view's own position. For example, with 50 µm per view and d = 256, good
view 10 at 0 µm, bad view 11 and good view 12 at 100 µm, DZ stays at 50 µm
and view 12 predicts Z = 12,900 µm.

10.5.4 Table index
~~~~~~~~~~~~~~~~~~

The predicted position is mapped to a table position in the following steps,
all exact integers:

1. R = Z − ORG, signed, 33 bits, not wrapped.
2. If R < 0, the index is I = 0 and the fraction F = 0.
3. Otherwise P = R · SCL (up to 64 bits). If floor(P / 2^24) >= 4,095, then
   I = 4,095 and F = 0. Otherwise I = floor(P / 2^24) and
   F = floor(P / 2^10) mod 2^14.

F is the position between entry I and entry I + 1 in units of 2^-14. Both
ends clamp to the end entry with a zero fraction.

10.5.5 Interpolation
~~~~~~~~~~~~~~~~~~~~

The two entries A = T[I] and B = T[min(I + 1, 4,095)] are read from the
table, unsigned Q2.14. The factor is

ZFAC = A + floor(((B − A) · F + 2^13) / 2^14)

where B − A is signed and the floor rounds toward minus infinity. ZFAC lies
between A and B and needs no saturation. The unit writes COUCH and ZFAC and
passes every other field unchanged.

10.5.6 Table access
~~~~~~~~~~~~~~~~~~~

The table is a 4,096 × 16 ``mbt_ram_sp``. The unit reads it twice per record.
The register unit reaches it with one-cycle requests on ``mbt_reg_ztab_*``,
only while the block is disabled and drained. A write takes effect at the
clock edge that ends the request cycle. Read data is valid on
``mbt_zrf_ztab_rdata`` ``MBT_TAB_RD_LAT`` = 2 cycles after the request and
holds until the data of the next read request replaces it. The RAM contents
are not reset. Should a request meet a record read, the record read wins, the
request is lost and the bound checker flags it.

10.5.7 Build without the z reference
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``ZREF_ON`` = 0 the unit has no RAM, no state and no arithmetic. The
record passes through one register with ZFAC = 0x4000 (1.0) and COUCH and
every other field unchanged, so ``MBT_ZRF_LAT`` is 1. Table writes are
ignored and table reads return 0 after the same ``MBT_TAB_RD_LAT`` cycles.

10.5.8 Pipeline and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following table lists the stages of ``mbt_zrf`` with ``ZREF_ON`` = 1.
Stage sk holds a record that entered k cycles earlier.

=======  ==================================================================
Stage    Work
=======  ==================================================================
s1       record into the FIFO, view class, COUCH − Z_G, configuration load
s2       DZ, Z_G and NBAD updated
s3       partial products of n·DZ and d·DZ (``mbt_step_mul``)
s4       partial sums (``mbt_step_mul``)
s5       n·DZ and d·DZ
s6       COUCH
s7       Z
s8       R
s9       partial products of R · SCL
s10      middle sum
s11      lower and upper halves of P
s12      I, I + 1 and F with clamping, read of T[I] issued
s13      read of T[I + 1] issued
s14      A registered
s15      B − A
s16      rounded (B − A) · F
s17      ZFAC, output register
=======  ==================================================================

The RAM is busy with record reads in the cycles in which a record is in s12
and s13.

The following table lists the constants of the unit, defined in
``mbt_zrf_defs.vh``.

=======================  =====  =============================================
Constant                 Value  Meaning
=======================  =====  =============================================
``MBT_ZRF_LAT``          17     input record to output record, ``ZREF_ON`` = 1
``MBT_ZRF_LAT_OFF``      1      input record to output record, ``ZREF_ON`` = 0
``MBT_ZRF_II``           16     minimum spacing of input records
=======================  =====  =============================================

The state update of a record is complete at the end of s1. Stages s3 and s6
read DZ and Z_G after that update and before the next record can arrive,
because records are spaced at least 16 cycles apart. Angle and z reference
together take ``MBT_ANG_LAT`` + ``MBT_ZRF_LAT`` = 27 cycles from the ingest
record, well before reduce delivers the metric of the same view.

10.5.9 Reset and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reset clears the state, the active copies, the pipeline, the output record
and the table read data, and keeps the table contents. ``mbt_reg_cfg_load``
clears the state of section 10.5.3 and loads the copies. A history clear and
a safe-state clear do not affect the unit.
