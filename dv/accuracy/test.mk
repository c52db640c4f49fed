include dv/accuracy/accuracy.mk
