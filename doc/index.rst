Idaho-NFC
=========

.. toctree::
   :maxdepth: 2

   architecture
   interfaces
   registers
   integration
   recovery
   units/frontend
   units/recovery
   units/die_sched
   units/chan_seq
   units/phy_adapter
   units/bufmgr
   units/codec
   units/bch_encsyn
   units/kes
   units/chien
   units/corr
   units/dma
   units/xor
   units/common
   test_plan
   units/codec_tb
   formal
   synthesis
