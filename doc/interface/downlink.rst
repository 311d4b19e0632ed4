Downlink jobs precode layer vectors onto the antennas in ``mtr_apply`` and scale them in ``mtr_dlout``.
