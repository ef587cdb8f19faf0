Configurations
==============

``omr_top`` has one parameter, ``CONFIG``, that selects a shipped configuration:
``0`` (``OMR_CFG_ENCLOSURE_100G``, the default) or ``1`` (``OMR_CFG_BOOT_25G``). Every size
below is derived from it in ``omr_top`` and passed down as unit parameters; ``omr_top`` stops
elaboration for any other value, and each unit checks the parameters it receives.

One file list, ``rtl/omr.f``, names the sources of both; the tools select the configuration with
``-GCONFIG=0`` or ``-GCONFIG=1`` (``make lint`` and ``make elab`` run both).

Sizes marked *chosen* are not given by the requirements; the value was chosen to scale with
the configuration and may change.

======================== ==================== =============== ==========================
Parameter                enclosure-100g       boot-25g        Source
======================== ==================== =============== ==========================
``DATA_W`` datapath       512 bits             128 bits        requirements
``NUM_QP`` QPs            16,384               64              requirements
``CTX_ENTRIES``           512                  16              requirements
``CTX_WAYS``              4                    2               requirements
``CTX_ROB_ENTRIES``       256                  16              boot: chosen
``DESC_CELLS``            256                  8               requirements
``DESC_SLOTS``            8                    4               requirements
``KEY_ENTRIES``           128                  16              requirements
``PAGE_ENTRIES``          256                  32              boot: chosen
``MAX_RD_OUT`` reads      64                   8               requirements
``MAX_WR_OUT`` writes     32                   8               boot: chosen
``RD_ROB_BYTES``          16 KB                4 KB            boot: requirements 2 KB, grown (six clients)
``TXBUF_BYTES``           32 KB                4 KB            requirements
``RXBUF_BYTES``           64 KB                8 KB            requirements
``MAX_MTU``               4,096 bytes          1,024 bytes     requirements
``RAW_QUEUES``            64                   4               requirements
``RSS_ENTRIES``           128                  128             requirements
``TRACE_DEPTH``           4,096 x 128 bits     256 x 128 bits  requirements
``NUM_CQ``                1,024                16              chosen
``DB_FIFO_DEPTH``         64                   64              requirements (main)
``RRT_ENTRIES``           256                  16              boot: chosen
``TIMER_SLOTS``           1,024                64              boot: chosen
``NUM_COUNTERS``          64 x 48 bits         64 x 48 bits    requirements (main)
``AXI_RID_W``             6                    3               log2 of ``MAX_RD_OUT``
``AXI_WID_W``             5                    3               log2 of ``MAX_WR_OUT``
======================== ==================== =============== ==========================

Minimum MTU is 256 bytes in both. Messages are up to 2 GB in both.
