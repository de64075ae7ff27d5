# Narrower keys and fields for the match merge proof, on top of the reduced sizes
s/\(localparam int STATE_W = \)[0-9]*;/\14;/
s/\(localparam int OFFSET_W = \)[0-9]*;/\14;/
s/\(localparam int GIDX_W = \)[0-9]*;/\11;/
s/\(localparam int MAX_FLOW_GROUPS = \)[0-9]*;/\12;/
s/\(localparam int FLOW_ID_W = \)[0-9]*;/\14;/
s/\(localparam int SEQ_W = \)[0-9]*;/\14;/
s/\(localparam int FLOW_BYTES_W = \)[0-9]*;/\14;/
