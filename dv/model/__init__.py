# Bollard-SSF reference model
