bind kd_ctrl kd_ctrl_commit_props u_commit_props (.*);
