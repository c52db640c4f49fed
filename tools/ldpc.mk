# Decoder synthesis and structural checks
