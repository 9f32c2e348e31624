fe/mrx_fe_lane.v
fe/mrx_fe.v
