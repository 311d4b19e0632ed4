ADMM detection runs on the four tiles of the apply array and in ``mtr_admm``.
