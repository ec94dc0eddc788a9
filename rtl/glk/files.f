rtl/glk/mbt_glk_tx.v
rtl/glk/mbt_glk_acktab.v
rtl/glk/mbt_glk_rbmon.v
rtl/glk/mbt_glk.v
