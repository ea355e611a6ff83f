-F mtp_dfe.f
-GNumChains=2
